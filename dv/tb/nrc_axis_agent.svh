// =============================================================================
// nrc_axis_agent.svh : data-stream ready driver and beat monitor
// =============================================================================

class nrc_axis_agent;

  virtual nrc_tb_if vif;
  nrc_ready_mode_e  mode           = ReadyHigh;
  int unsigned      percent        = 100;

  // TREADY was low at some edge
  bit               ready_dropped;

  function new(virtual nrc_tb_if vif);
    this.vif = vif;
  endfunction

  function void set_mode(nrc_ready_mode_e mode, int unsigned percent = 100);
    this.mode    = mode;
    this.percent = percent;
  endfunction

  function bit next_ready();
    case (mode)
      ReadyHigh:   return 1'b1;
      ReadyRandom: return ($urandom % 100) < percent;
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
