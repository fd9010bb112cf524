// =============================================================================
// nrc_axis_agent.svh : data-stream ready driver and beat monitor
// =============================================================================

class nrc_axis_agent;

  virtual nrc_tb_if vif;
  nrc_ready_mode_e  mode           = ReadyHigh;
  int unsigned      percent        = 100;

  // TREADY was low at some edge, and edges where it held back a beat
  bit               ready_dropped;
  longint           stalls;

  // bursts: low for 1 to burst_low_max edges, then high for burst_high_min
  // to burst_high_max edges
  int unsigned      burst_low_max  = 3;
  int unsigned      burst_high_min = 150;
  int unsigned      burst_high_max = 300;
  int unsigned      burst_left;
  bit               burst_low;

  function new(virtual nrc_tb_if vif);
    this.vif = vif;
  endfunction

  function void set_mode(nrc_ready_mode_e mode, int unsigned percent = 100);
    this.mode    = mode;
    this.percent = percent;
  endfunction

  function void set_bursts(int unsigned low_max, int unsigned high_min, int unsigned high_max);
    mode           = ReadyBursts;
    burst_low_max  = low_max;
    burst_high_min = high_min;
    burst_high_max = high_max;
    burst_low      = 1'b0;
    burst_left     = high_min;
  endfunction

  function bit next_ready();
    case (mode)
      ReadyHigh:   return 1'b1;
      ReadyRandom: return ($urandom % 100) < percent;
      ReadyBursts: begin
        if (burst_left == 0) begin
          burst_low = !burst_low;
          burst_left = burst_low ? nrc_random::range(1, burst_low_max) :
              nrc_random::range(burst_high_min, burst_high_max);
        end
        burst_left--;
        return !burst_low;
      end
      default:     return 1'b0;
    endcase
  endfunction

  // TREADY for the coming edge
  function void drive();
    vif.tready = next_ready();
    if (!vif.tready) ready_dropped = 1'b1;
  endfunction

  // Beat accepted at the coming edge; outputs are flops and hold until then.
  function bit sample (longint word, output nrc_dut_beat_t beat);
    if (vif.tvalid && !vif.tready) stalls++;
    if (!(vif.tvalid && vif.tready)) return 1'b0;
    beat.data  = vif.tdata;
    beat.keep  = vif.tkeep;
    beat.last  = vif.tlast;
    beat.sop   = vif.tuser[0];
    beat.bad   = vif.tuser[1];
    beat.cause = vif.tuser[4:2];
    beat.word  = word;
    return 1'b1;
  endfunction

endclass
