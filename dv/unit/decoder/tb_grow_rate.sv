// Growth rate and pass profile monitor

module tb_grow_rate
  import amb_pkg::NODE_W, amb_pkg::NODE_COUNT;
#(
    parameter int unsigned LANES      = 4,
    parameter int unsigned ROUNDS_MAX = 24
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_growing,
    input logic [        2:0]             i_phase,
    input logic                           i_take,
    input logic [  LANES-1:0]             i_lane,
    // Growth engine state for the profile
    input logic                           i_scan_valid,
    input logic                           i_query_done,
    input logic                           i_limit_idle,
    input logic                           i_pipe_idle,
    input logic                           i_limit_stage_valid,
    input logic                           i_req_valid,
    input logic                           i_req_ready,
    input logic                           i_root_union_idle,
    // Activity results and the roots that each union wrote
    input logic                           i_res_fire,
    input logic [  LANES-1:0]             i_res_lane,
    input logic [  LANES-1:0]             i_res_query,
    input logic [  LANES-1:0][NODE_W-1:0] i_res_node,
    input logic [  LANES-1:0][NODE_W-1:0] i_res_root,
    input logic                           i_union_fire,
    input logic [2*LANES-1:0]             i_union_write,
    input logic [2*LANES-1:0][NODE_W-1:0] i_union_addr
);

  // Growth engine phase codes
  localparam logic [2:0] PHASE_IDLE = 3'd0;
  localparam logic [2:0] PHASE_ZERO = 3'd1;
  localparam logic [2:0] PHASE_QUERY = 3'd2;
  localparam logic [2:0] PHASE_GROW = 3'd3;
  localparam logic [2:0] PHASE_DONE = 3'd4;
  localparam logic [2:0] PHASE_LIMIT = 3'd5;

  // Profile classes of a busy cycle
  typedef enum int {
    CLASS_ZERO   = 0,
    CLASS_QUERY  = 1,
    CLASS_LIMIT  = 2,
    CLASS_GROW   = 3,
    CLASS_STALL  = 4,
    CLASS_CHANGE = 5,
    CLASS_DRAIN  = 6,
    COUNT_GROUPS = 7,
    COUNT_NODES  = 8,
    COUNT_KEPT   = 9
  } class_e;
  localparam int unsigned CLASSES = 10;
  localparam int unsigned BUSY_CLASSES = 7;

  logic   [       2:0] phase_seen;
  int                  round;
  longint              round_windows [  ROUNDS_MAX];
  longint              round_cycles  [  ROUNDS_MAX];
  longint              round_nodes   [  ROUNDS_MAX];

  // Profile by pass, with the activity queries that end the window kept apart
  int                  pass;
  bit                  pass_grew;
  bit                  query_started;
  longint              pass_now      [     CLASSES];
  longint              profile_cycles[  ROUNDS_MAX] [CLASSES];
  longint              end_windows;
  longint              end_cycles    [     CLASSES];
  longint              zero_windows;
  longint              zero_cycles;

  // Root that each node's last query returned, and the roots that a union wrote since
  logic   [NODE_W-1:0] last_root     [  NODE_COUNT];
  bit                  last_known    [  NODE_COUNT];
  bit                  root_touched  [NODE_COUNT+1];
  longint              pass_cycles;
  longint              passes;

  initial begin
    phase_seen    = '0;
    round         = 0;
    pass          = 0;
    pass_grew     = 1'b0;
    query_started = 1'b0;
    end_windows   = 0;
    zero_windows  = 0;
    zero_cycles   = 0;
    pass_cycles   = 0;
    passes        = 0;
    for (int k = 0; k < ROUNDS_MAX; k++) begin
      round_windows[k] = 0;
      round_cycles[k]  = 0;
      round_nodes[k]   = 0;
      for (int c = 0; c < CLASSES; c++) begin
        profile_cycles[k][c] = 0;
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      pass_now[c]   = 0;
      end_cycles[c] = 0;
    end
  end

  // Classify one busy cycle of the growth engine
  // A query phase is a phase change until its first group enters the root table, which covers
  // the drain of the last unions. The limit scan counts once every query result is back.
  function automatic class_e classify();
    logic pipe_busy;
    pipe_busy = !i_pipe_idle || i_limit_stage_valid;
    case (i_phase)
      PHASE_ZERO:  return CLASS_ZERO;
      PHASE_QUERY: begin
        if (!i_query_done && (query_started || (i_req_valid && i_req_ready))) begin
          return CLASS_QUERY;
        end
        if (!i_query_done) begin
          return i_root_union_idle ? CLASS_CHANGE : CLASS_DRAIN;
        end
        return (!i_limit_idle || pipe_busy) ? CLASS_LIMIT : CLASS_CHANGE;
      end
      PHASE_LIMIT: return (!i_limit_idle || pipe_busy) ? CLASS_LIMIT : CLASS_CHANGE;
      PHASE_GROW: begin
        if (i_req_valid && !i_req_ready) begin
          return CLASS_STALL;
        end
        return (i_scan_valid || pipe_busy) ? CLASS_GROW : CLASS_CHANGE;
      end
      default:     return CLASS_CHANGE;
    endcase
  endfunction

  // Add the pass just ended to its row of the table, or to the end of the window
  task automatic close_pass();
    if (pass_grew) begin
      for (int c = 0; c < CLASSES; c++) begin
        profile_cycles[pass][c] += pass_now[c];
      end
    end else if (pass > 0) begin
      end_windows++;
      for (int c = 0; c < CLASSES; c++) begin
        end_cycles[c] += pass_now[c];
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      pass_now[c] = 0;
    end
    pass_grew = 1'b0;
  endtask

  // Count grown nodes and cycles of each growth round, rounds above the table in its last row
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_seen <= '0;
      for (int c = 0; c < CLASSES; c++) begin
        pass_now[c] = 0;
      end
      pass      = 0;
      pass_grew = 1'b0;
    end else begin
      phase_seen <= i_phase;
      if (i_growing && i_phase != PHASE_ZERO) begin
        pass_cycles++;
      end
      if (i_phase == PHASE_ZERO && phase_seen != PHASE_ZERO) begin
        foreach (last_known[n]) last_known[n] = 1'b0;
        round = 0;
        pass  = 0;
        for (int c = 0; c < CLASSES; c++) begin
          pass_now[c] = 0;
        end
        pass_grew = 1'b0;
        zero_windows++;
      end
      if (i_phase == PHASE_GROW) begin
        if (phase_seen != PHASE_GROW) begin
          foreach (root_touched[n]) root_touched[n] = 1'b0;
          round = (round < ROUNDS_MAX - 1) ? round + 1 : round;
          round_windows[round]++;
        end
        round_cycles[round]++;
        if (i_take) begin
          round_nodes[round] += $countones(i_lane);
        end
      end

      // Profile
      if (i_phase == PHASE_QUERY && phase_seen != PHASE_QUERY) begin
        close_pass();
        pass          = (pass < ROUNDS_MAX - 1) ? pass + 1 : pass;
        query_started = 1'b0;
      end
      if (i_phase == PHASE_GROW) begin
        pass_grew = 1'b1;
      end
      if (i_phase == PHASE_ZERO) begin
        zero_cycles++;
      end else if (i_phase != PHASE_IDLE) begin
        pass_now[classify()]++;
      end
      // Count the queries that no union made necessary: the node's root since its last query
      // took part in no union
      if (i_union_fire) begin
        for (int w = 0; w < 2 * LANES; w++) begin
          if (i_union_write[w]) begin
            root_touched[i_union_addr[w]] = 1'b1;
          end
        end
      end
      if (i_res_fire) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (i_res_lane[lane] && i_res_query[lane] && i_res_node[lane] < NODE_COUNT) begin
            if (last_known[i_res_node[lane]] && !root_touched[last_root[i_res_node[lane]]]) begin
              pass_now[COUNT_KEPT]++;
            end
            last_root[i_res_node[lane]]  = i_res_root[lane];
            last_known[i_res_node[lane]] = 1'b1;
          end
        end
      end
      if (i_phase == PHASE_QUERY && i_req_valid && i_req_ready) begin
        query_started = 1'b1;
        pass_now[COUNT_GROUPS]++;
        pass_now[COUNT_NODES] += $countones(i_lane);
      end
      if (i_phase == PHASE_DONE) begin
        close_pass();
      end
    end
  end

  function automatic string profile_line(longint cycles[CLASSES], longint count);
    longint total;
    total = 0;
    for (int c = int'(CLASS_QUERY); c < BUSY_CLASSES; c++) begin
      total += cycles[c];
    end
    return $sformatf(
        "%0.1f query groups of %0.1f nodes (%0.1f of them in clusters that no union changed), queries %0.1f, limit scan %0.1f, growth scan %0.1f, union stalls %0.1f, phase changes %0.1f (union drain %0.1f), total %0.1f cycles",
        real'(cycles[COUNT_GROUPS]) / count,
        real'(cycles[COUNT_NODES]) / count,
        real'(cycles[COUNT_KEPT]) / count,
        real'(cycles[CLASS_QUERY]) / count,
        real'(cycles[CLASS_LIMIT]) / count,
        real'(cycles[CLASS_GROW]) / count,
        real'(cycles[CLASS_STALL]) / count,
        real'(cycles[CLASS_CHANGE] + cycles[CLASS_DRAIN]) / count,
        real'(cycles[CLASS_DRAIN]) / count,
        real'(total) / count
    );
  endfunction

  // Add the growth passes of a decoded window
  function automatic void add_passes(int count);
    passes += count;
  endfunction

  // Print nodes grown per cycle, per growth round and over all rounds, the pass profile, then the
  // figure line
  task automatic report(string prefix, string type_name, output bit ok);
    longint cycles;
    longint nodes;
    longint profile_passes;
    longint all_cycles     [CLASSES];
    cycles         = 0;
    nodes          = 0;
    profile_passes = 0;
    for (int c = 0; c < CLASSES; c++) begin
      all_cycles[c] = 0;
    end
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

    // Profile by pass
    for (int k = 1; k < ROUNDS_MAX; k++) begin
      if (round_windows[k] == 0) continue;
      profile_passes += round_windows[k];
      for (int c = 0; c < CLASSES; c++) begin
        all_cycles[c] += profile_cycles[k][c];
      end
      $display("%s: profile of pass %0d%s, %0d windows, mean %s", prefix, k,
               (k == ROUNDS_MAX - 1) ? " and later" : "", round_windows[k], profile_line(
               profile_cycles[k], round_windows[k]));
    end
    if (zero_windows > 0) begin
      $display("%s: profile of zero-weight fusion, %0d windows, mean %0.1f cycles", prefix,
               zero_windows, real'(zero_cycles) / zero_windows);
    end
    if (end_windows > 0) begin
      $display("%s: profile of the last activity queries, %0d windows, mean %s", prefix,
               end_windows, profile_line(end_cycles, end_windows));
    end
    if (profile_passes > 0) begin
      $display("%s: profile of all %0d passes, mean %s", prefix, profile_passes, profile_line(
               all_cycles, profile_passes));
      for (int c = 0; c < CLASSES; c++) begin
        all_cycles[c] += end_cycles[c];
      end
      $display("%s: profile with the last activity queries shared over the passes, mean %s",
               prefix, profile_line(all_cycles, profile_passes));
      $display("%s: %0.2f passes a window, %0.2f nodes a cycle in the growth scans", prefix,
               real'(profile_passes) / zero_windows, real'(nodes) / real'(cycles));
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
