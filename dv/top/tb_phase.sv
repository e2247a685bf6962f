// Correlated pass probe

module tb_phase
  import tb_phase_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_launch,
    input logic i_correlate,
    input logic o_first_done,
    input logic second_launch,
    input logic o_done
);

  int   slot = -1;
  logic run_r = 1'b0;
  logic in_reset_r = 1'b1;
  int   phase = PHASE_OUTSIDE;
  int   since = 0;

  initial begin
    slot             = probes;
    probes           = probes + 1;
    probe_name[slot] = $sformatf("%m");
  end

  // Follow the passes of a correlated window from its launch to its commit
  always @(posedge i_clk) begin
    since++;

    // Record a core reset or a dropped run in the phase that it cuts
    if (!i_rst_n && !in_reset_r) begin
      record(slot, EVENT_RESET, phase, since);
      phase = PHASE_OUTSIDE;
    end else if (i_rst_n && run_r && !i_run) begin
      record(slot, EVENT_DROP, phase, since);
      phase = PHASE_OUTSIDE;
    end

    if (i_rst_n) begin
      if (i_launch) begin
        phase = i_correlate ? PHASE_FIRST : PHASE_OUTSIDE;
        since = 0;
        if (i_correlate) launches[slot]++;
      end else if (o_first_done && phase == PHASE_FIRST) begin
        phase = PHASE_MARKS;
        since = 0;
      end else if (second_launch && phase == PHASE_MARKS) begin
        phase = PHASE_SECOND;
        since = 0;
      end else if (o_done && phase == PHASE_SECOND) begin
        phase = PHASE_OUTSIDE;
        completed[slot]++;
      end
    end
    current_phase[slot] = phase;
    current_since[slot] = since;
    in_reset_r          = !i_rst_n;
    run_r               = i_rst_n && i_run;
  end

endmodule

bind amb_decoder tb_phase u_phase (.*);
