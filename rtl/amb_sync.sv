// Two-flop synchronizer

module amb_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] meta_r;
  logic [WIDTH-1:0] sync_r;

  // Bits are synchronized one by one, so a bus must change one bit at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= i_d;
      sync_r <= meta_r;
    end
  end

  assign o_q = sync_r;

  // Assertions
`ifndef SYNTHESIS
  a_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_q == RESET_VALUE)
  else $error("synchronizer left reset with %h", o_q);
`endif

endmodule
