// Growth decision of one lane

module amb_grow_lane
  import amb_pkg::SLOT_COUNT, amb_pkg::SLOT_BOUND, amb_pkg::WEIGHT_W, amb_pkg::COUNT_W;
  import amb_pkg::node_entry_t, amb_pkg::cal_row_t, amb_pkg::flag_weight;
#(
    localparam int unsigned STEP_MAX = (1 << WEIGHT_W) - 1
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_check,
    input  logic                                      i_zero,
    input  logic                                      i_limit,
    input  logic        [  WEIGHT_W-1:0]              i_step,
    input  logic                                      i_pass,
    input  logic                                      i_marked,
    input  logic        [  WEIGHT_W-1:0]              i_corr_weight,
    input  node_entry_t                               i_own,
    input  cal_row_t                                  i_weight,
    input  logic        [SLOT_COUNT-1:0]              i_exists,
    input  logic        [SLOT_COUNT-1:0]              i_boundary,
    input  logic        [SLOT_COUNT-1:0]              i_front,
    input  logic        [SLOT_COUNT-1:0]              i_below,
    input  logic        [SLOT_COUNT-1:0]              i_peer,
    input  logic        [SLOT_COUNT-1:0][COUNT_W-1:0] i_far_count,
    input  logic        [SLOT_COUNT-1:0]              i_far_fused,
    output node_entry_t                               o_entry,
    output logic        [SLOT_COUNT-1:0]              o_report,
    output logic                                      o_settled,
    output logic        [  STEP_MAX-1:0]              o_limit,
    output logic                                      o_second
);

  logic [SLOT_COUNT-1:0] conflict;
  logic [SLOT_COUNT-1:0] over;
  logic [SLOT_COUNT-1:0] slot_marked;

  // Marks of the space and boundary slots, which count only in a second pass with its list whole
  assign slot_marked = i_marked ? SLOT_COUNT'(i_own.mark) : '0;

  // Steps that an edge with this many half-edges left allows, bit j for a step of at most j + 1
  // An edge that grows from both ends allows half its remainder, rounded up.
  function automatic logic [STEP_MAX-1:0] step_limit(logic signed [WEIGHT_W+1:0] remaining,
                                                     logic both_ends);
    logic [STEP_MAX-1:0] mask;
    for (int j = 0; j < STEP_MAX; j++) begin
      mask[j] = both_ends ? (remaining <= $signed((WEIGHT_W + 2)'(2 * j + 2))) :
          (remaining <= $signed((WEIGHT_W + 2)'(j + 1)));
    end
    return mask;
  endfunction

  // Grow every unfused slot by the step and find the edges that fuse
  // The far end's count is the one before this pass when it grows in this pass and has not been
  // written yet (a later node, or an earlier lane of this group), so both ends reach the same sum.
  // A far end grown in an earlier group has written its verdict into its fused flag.
  always_comb begin
    o_entry      = i_own;
    o_entry.pass = i_pass;
    o_report     = '0;
    o_settled    = 1'b1;
    o_limit      = '0;
    conflict     = '0;
    over         = '0;
    o_second     = 1'b0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      logic        [WEIGHT_W-1:0] weight;
      logic        [WEIGHT_W-1:0] second;
      logic                       far_done;
      logic                       far_grows;
      logic        [   COUNT_W:0] own_sum;
      logic        [   COUNT_W:0] far_sum;
      logic        [ COUNT_W-1:0] own_grown;
      logic        [ COUNT_W-1:0] far_grown;
      logic        [ COUNT_W-1:0] own_use;
      logic        [ COUNT_W-1:0] far_use;
      logic signed [WEIGHT_W+1:0] remaining;
      logic                       blocked;

      // Weight after the flags and marks, the lower of both qubits for the boundary slot
      weight = flag_weight(i_own.code[s], i_weight.slot[s]);
      if (slot_marked[s] && i_corr_weight < weight) begin
        weight = i_corr_weight;
      end
      if (s == int'(SLOT_BOUND)) begin
        second = flag_weight(i_own.code2, i_weight.second);
        if (i_marked && i_own.mark2 && i_corr_weight < second) begin
          second = i_corr_weight;
        end
        if (second < weight) begin
          weight   = second;
          o_second = 1'b1;
        end
      end

      // Counts after the step, stopped at the weight
      far_done  = i_front[s] && i_below[s] && !i_peer[s];
      far_grows = i_front[s] && !far_done && !i_limit;
      own_sum   = {1'b0, i_own.count[s]} + {1'b0, i_step};
      far_sum   = {1'b0, i_far_count[s]} + {1'b0, i_step};
      own_grown = (own_sum > {1'b0, weight}) ? weight : own_sum[COUNT_W-1:0];
      far_grown = (far_sum > {1'b0, weight}) ? weight : far_sum[COUNT_W-1:0];
      own_use   = i_limit ? i_own.count[s] : own_grown;
      far_use   = far_grows ? far_grown : i_far_count[s];
      remaining = $signed({2'b00, weight}) - $signed({2'b00, own_use}) - $signed({2'b00, far_use});
      blocked   = i_own.fused[s] || i_far_fused[s] || (weight == '0);

      if (!i_exists[s]) begin
        o_report[s] = 1'b0;
      end else if (i_zero) begin
        o_report[s] = (weight == '0) && (i_boundary[s] || !i_below[s]);
      end else if (i_limit) begin
        if (!blocked) begin
          o_limit = o_limit | step_limit(remaining, !i_boundary[s] && i_front[s]);
        end
      end else if (blocked) begin
        if (!i_boundary[s]) begin
          o_entry.fused[s] = 1'b1;
        end
      end else begin
        o_entry.count[s] = own_grown;
        if (remaining <= 0 && !far_done) begin
          o_entry.fused[s] = 1'b1;
          o_report[s]      = !i_peer[s];
        end else begin
          o_limit     = o_limit | step_limit(remaining, !i_boundary[s] && i_front[s]);
          conflict[s] = (remaining <= 0);
        end
      end
      if (i_exists[s] && !o_entry.fused[s] && weight != '0) begin
        o_settled = 1'b0;
      end
      over[s] = i_exists[s] && o_entry.count[s] > weight;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The earlier end of an edge that grows from both ends decides its fusion from the same sum
  a_both_ends_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check && !i_zero && !i_limit |-> conflict == '0)
  else $error("edge found fused that the grower below left unfused");

  a_count_within_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check && !i_zero |-> over == '0)
  else $error("count grown past its edge weight");

  a_decision_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check && !i_zero |-> !$isunknown(
      {o_entry, o_report, o_settled, o_limit}
  ))
  else $error("growth decision from unknown node store data");
`endif

endmodule
