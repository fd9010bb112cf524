// =============================================================================
// nrc_apb_driver.svh : APB4 requester for register access
// =============================================================================

class nrc_apb_driver;

  virtual nrc_tb_if vif;
  semaphore         bus;

  // access cycles with PREADY low
  int unsigned      wait_limit      = 256;
  int unsigned      last_wait;
  bit               last_abandoned;

  function new(virtual nrc_tb_if vif);
    this.vif = vif;
    bus = new(1);
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = '0;
    vif.pwdata  = '0;
    vif.pstrb   = '0;
    vif.pprot   = '0;
  endfunction

  // Inputs change on the falling edge of pclk and outputs are read 100 ps
  // later, which is the value the rising edge will see. With at_once set the
  // caller must already be at a falling edge.
  task transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                input bit at_once = 1'b0);
    bus.get(1);
    if (!at_once) @(negedge vif.pclk);

    // setup
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = write ? wdata : 32'($urandom);
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = 3'($urandom);

    // access
    @(negedge vif.pclk);
    vif.penable    = 1'b1;
    last_wait      = 0;
    last_abandoned = 1'b0;
    forever begin
      #100ps;
      if (!vif.preset_n) begin
        last_abandoned = 1'b1;
        break;
      end
      if (vif.pready) break;
      @(negedge vif.pclk);
      last_wait++;
      if (last_wait > wait_limit)
        fail_test($sformatf("APB access to 0x%03x waited %0d cycles for PREADY", addr, last_wait));
    end
    rdata = vif.prdata;
    err   = vif.pslverr | last_abandoned;

    // complete on the rising edge
    @(posedge vif.pclk);
    #100ps;
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    bus.put(1);
  endtask

  task write(input logic [11:0] addr, input logic [31:0] data, output bit err,
             input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, '0, 4'h0, data, err);
  endtask

endclass
