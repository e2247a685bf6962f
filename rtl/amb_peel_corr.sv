// Peeling correction merge

module amb_peel_corr
  import amb_pkg::correction_t;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned DEPTH = 4
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic        [LANES-1:0] i_valid,
    output logic        [LANES-1:0] o_ready,
    input  correction_t [LANES-1:0] i_corr,
    output logic                    o_valid,
    input  logic                    i_ready,
    output correction_t             o_corr,
    output logic                    o_busy
);

  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  // The lane index wraps by truncation
  if ((1 << LANE_W) != LANES) begin : g_lanes_check
    $error("amb_peel_corr needs a power-of-two lane count");
  end

  logic        [ LANES-1:0] held;
  logic        [ LANES-1:0] pop;
  correction_t [ LANES-1:0] head;
  logic        [LANE_W-1:0] pick;
  logic        [LANE_W-1:0] start_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    amb_fifo #(
        .WIDTH($bits(correction_t)),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n && !i_flush),
        .i_valid(i_valid[lane]),
        .o_ready(o_ready[lane]),
        .i_data (i_corr[lane]),
        .o_valid(held[lane]),
        .i_ready(pop[lane]),
        .o_data (head[lane]),
        .o_count()
    );
  end

  // Pick the first held lane from the start lane on
  always_comb begin
    pick = start_r;
    for (int step = LANES - 1; step >= 0; step--) begin
      if (held[start_r+LANE_W'(step)]) begin
        pick = start_r + LANE_W'(step);
      end
    end
  end

  // Move on after a transfer, and keep the offered entry while it is stalled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      start_r <= '0;
    end else if (o_valid) begin
      start_r <= i_ready ? pick + 1'b1 : pick;
    end
  end

  assign o_valid = (held != '0);
  assign o_corr  = head[pick];
  assign o_busy  = o_valid;

  always_comb begin
    pop       = '0;
    pop[pick] = o_valid && i_ready;
  end

  // Assertions
`ifndef SYNTHESIS
  a_stalled_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_valid && !i_ready |=> o_valid && $stable(
      o_corr
  ))
  else $error("stalled correction changed");

  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid & ~o_ready) == '0)
  else $error("correction pushed into a full lane");
`endif

endmodule
