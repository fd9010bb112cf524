// =============================================================================
// nrc_tb_if.sv : testbench signals around nrc_top
// =============================================================================

interface nrc_tb_if (
    input logic clk,
    input logic pclk
);

  // resets
  logic        rst_n;
  logic        preset_n;

  // ADC, gates and AFE
  logic [47:0] adc_data;
  logic        read_gate;
  logic        servo_gate;
  logic [ 7:0] vga_code;

  // data stream
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 4:0] tuser;

  // servo stream and interrupt
  logic        servo_tvalid;
  logic        servo_tready;
  logic [31:0] servo_tdata;
  logic        irq;

  // APB4
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

endinterface
