// Saturating event counter

module amb_regs_counter #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned EVENTS = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic [EVENTS-1:0] i_event,
    output logic [ WIDTH-1:0] o_count
);

  localparam logic [WIDTH-1:0] COUNT_MAX = '1;

  logic [WIDTH-1:0] count_r;
  logic [WIDTH-1:0] count_nxt;
  logic [  WIDTH:0] sum;

  // Add every event of the cycle, hold at the top, clear wins
  always_comb begin
    sum = {1'b0, count_r};
    for (int index = 0; index < EVENTS; index++) begin
      sum = sum + (WIDTH + 1)'(i_event[index]);
    end
    count_nxt = sum[WIDTH] ? COUNT_MAX : sum[WIDTH-1:0];
    if (i_clear) begin
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

  // Assertions
`ifndef SYNTHESIS
  a_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == COUNT_MAX && !i_clear |=> count_r == COUNT_MAX)
  else $error("counter left its maximum without a clear");
`endif

endmodule
