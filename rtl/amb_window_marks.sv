// Pass-1 marks of one type

module amb_window_marks
  import amb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_clear,
    input  logic        i_launch,
    input  logic        i_correlate,
    input  logic        i_no_graph,
    input  logic        i_collect,
    input  logic        i_corr_valid,
    input  logic        i_corr_first,
    input  correction_t i_corr,
    output logic        o_take,
    input  logic        i_first_done,
    output logic        o_mark_valid,
    output mark_t       o_mark,
    output logic        o_marks_end
);

  logic  take;
  logic  mark_valid_r;
  logic  mark_valid_nxt;
  mark_t mark_r;
  logic  end_pending_r;
  logic  end_pending_nxt;
  logic  marks_end_r;
  logic  ended_r;
  logic  ended_nxt;

  // Take every pass-1 correction at once, because the other decoder never holds a mark back
  assign o_take         = i_collect;
  assign take           = i_corr_valid && i_corr_first && i_collect;

  // Forward space corrections as marks
  assign mark_valid_nxt = take && (i_corr.kind == CORR_SPACE) && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= mark_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_valid_nxt) begin
      mark_r.layer <= i_corr.layer;
      mark_r.qubit <= i_corr.index;
    end
  end

  // End the marks once pass 1 is done, or right after the launch when this type has no graph.
  // The pulse goes out two cycles later, so it always follows the last mark.
  always_comb begin
    end_pending_nxt = 1'b0;
    ended_nxt       = ended_r;
    if (i_launch) begin
      ended_nxt = 1'b0;
      if (i_correlate && i_no_graph) begin
        end_pending_nxt = 1'b1;
        ended_nxt       = 1'b1;
      end
    end else if (i_first_done && i_correlate && !ended_r) begin
      end_pending_nxt = 1'b1;
      ended_nxt       = 1'b1;
    end
    if (i_clear) begin
      end_pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_pending_r <= 1'b0;
      marks_end_r   <= 1'b0;
      ended_r       <= 1'b0;
    end else begin
      end_pending_r <= end_pending_nxt;
      marks_end_r   <= end_pending_r && !i_clear;
      ended_r       <= ended_nxt;
    end
  end

  assign o_mark_valid = mark_valid_r;
  assign o_mark       = mark_r;
  assign o_marks_end  = marks_end_r;

  // Assertions
`ifndef SYNTHESIS
  a_first_correlated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_corr_valid && i_corr_first) || i_first_done |-> i_correlate)
  else $error("pass-1 correction or end of pass 1 in a window without correlation");

  a_first_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_valid && i_corr_first |-> i_collect)
  else $error("pass-1 correction outside the window's decode");

  a_no_mark_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ended_r && !i_launch |-> !take)
  else $error("pass-1 correction after the end of pass 1");

  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first_done |-> !ended_r || i_no_graph)
  else $error("pass 1 ended twice in one window");

  a_end_after_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marks_end_r |-> !mark_valid_r)
  else $error("end of marks together with a mark");
`endif

endmodule
