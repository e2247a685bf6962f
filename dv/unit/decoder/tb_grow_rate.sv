// Growth rate monitor

module tb_grow_rate #(
    parameter int unsigned LANES      = 4,
    parameter int unsigned ROUNDS_MAX = 24
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_growing,
    input logic [      2:0] i_phase,
    input logic             i_take,
    input logic [LANES-1:0] i_lane
);

  // Growth engine phase codes
  localparam logic [2:0] PHASE_ZERO = 3'd1;
  localparam logic [2:0] PHASE_GROW = 3'd3;

  logic   [2:0] phase_seen;
  int           round;
  longint       round_windows[ROUNDS_MAX];
  longint       round_cycles [ROUNDS_MAX];
  longint       round_nodes  [ROUNDS_MAX];
  longint       pass_cycles;
  longint       passes;

  initial begin
    phase_seen  = '0;
    round       = 0;
    pass_cycles = 0;
    passes      = 0;
    for (int k = 0; k < ROUNDS_MAX; k++) begin
      round_windows[k] = 0;
      round_cycles[k]  = 0;
      round_nodes[k]   = 0;
    end
  end

  // Count grown nodes and cycles of each growth round, rounds above the table in its last row
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_seen <= '0;
    end else begin
      phase_seen <= i_phase;
      if (i_growing && i_phase != PHASE_ZERO) begin
        pass_cycles++;
      end
      if (i_phase == PHASE_ZERO && phase_seen != PHASE_ZERO) begin
        round = 0;
      end
      if (i_phase == PHASE_GROW) begin
        if (phase_seen != PHASE_GROW) begin
          round = (round < ROUNDS_MAX - 1) ? round + 1 : round;
          round_windows[round]++;
        end
        round_cycles[round]++;
        if (i_take) begin
          round_nodes[round] += $countones(i_lane);
        end
      end
    end
  end

  // Add the growth passes of a decoded window
  function automatic void add_passes(int count);
    passes += count;
  endfunction

  // Print nodes grown per cycle, per growth round and over all rounds, then the figure line
  task automatic report(string prefix, string type_name, output bit ok);
    longint cycles;
    longint nodes;
    cycles = 0;
    nodes  = 0;
    for (int k = 1; k < ROUNDS_MAX; k++) begin
      if (round_windows[k] == 0) continue;
      cycles += round_cycles[k];
      nodes += round_nodes[k];
      $display(
          "%s: growth round %0d%s, %0d windows, mean %0.1f nodes in %0.1f cycles, %0.2f nodes per cycle",
          prefix, k, (k == ROUNDS_MAX - 1) ? " and later" : "", round_windows[k],
          real'(round_nodes[k]) / round_windows[k], real'(round_cycles[k]) / round_windows[k],
          real'(round_nodes[k]) / real'(round_cycles[k]));
    end
    if (cycles == 0) begin
      $display("%s: no growth round ran", prefix);
    end else begin
      $display("%s: all growth rounds, %0d nodes in %0d cycles, %0.2f nodes per cycle of %0d lanes",
               prefix, nodes, cycles, real'(nodes) / real'(cycles), LANES);
    end

    // A run with passes but no counted scan means the monitor lost the engine's signals
    ok = (passes == 0) || (cycles > 0 && nodes > 0 && pass_cycles > 0);
    if (!ok) begin
      $display("%s: %0d passes, but %0d nodes, %0d scan cycles and %0d pass cycles counted",
               prefix, passes, nodes, cycles, pass_cycles);
    end else if (passes > 0) begin
      $display(
          "FIGURE growth type=%s nodes_per_cycle=%0.3f cycles_per_pass=%0.1f passes=%0d nodes=%0d scan_cycles=%0d pass_cycles=%0d lanes=%0d",
          type_name, real'(nodes) / real'(cycles), real'(pass_cycles) / real'(passes), passes,
          nodes, cycles, pass_cycles, LANES);
    end
  endtask

endmodule
