// Root table check against a lane-order reference

module amb_root_harness
  import amb_pkg::EPOCH_W, amb_pkg::SLOT_W;
#(
    parameter  int unsigned              LANES       = 2,
    parameter  int unsigned              NODES       = 16,
    localparam int unsigned              ADDR_W      = $clog2(NODES) + 1,
    localparam int unsigned              BANKS       = 4,
    localparam int unsigned              BANK_WORDS  = NODES / BANKS,
    localparam int unsigned              BANK_ADDR_W = $clog2(BANK_WORDS),
    localparam logic        [ADDR_W-1:0] BOUNDARY    = ADDR_W'(NODES)
) (
    input logic                           i_clk,
    input logic                           i_start_n,
    input logic [EPOCH_W-1:0]             i_epoch,
    input logic [ ADDR_W-1:0]             i_cluster_cap,
    input logic [  BANKS-1:0]             i_set_valid,
    input logic [  BANKS-1:0][ADDR_W-1:0] i_set_node,
    input logic                           i_req_valid,
    input logic [  LANES-1:0]             i_req_lane,
    input logic [  LANES-1:0]             i_req_query,
    input logic [  LANES-1:0][ADDR_W-1:0] i_req_u,
    input logic [  LANES-1:0][ADDR_W-1:0] i_req_v,
    input logic [  LANES-1:0][SLOT_W-1:0] i_req_slot,
    input logic                           i_res_ready
);

  localparam int unsigned ENTRIES = NODES + 1;
  localparam int unsigned QUEUE = 8;
  localparam int unsigned SETUP_CYCLES = 2 + BANK_WORDS / 2;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned PATIENCE = 24;

  typedef struct packed {
    logic [LANES-1:0]             lane;
    logic [LANES-1:0]             tree;
    logic [LANES-1:0]             active;
    logic [LANES-1:0]             capped_odd;
    logic [LANES-1:0][ADDR_W-1:0] root;
    logic [LANES-1:0][ADDR_W-1:0] node;
  } expect_t;

  logic    [                3:0]             cycle_r;
  logic                                      rst_n;
  logic                                      clear_valid;
  logic    [    BANK_ADDR_W-1:0]             clear_word;
  logic                                      setup;
  logic                                      set_phase;
  logic                                      req_valid;
  logic                                      req_ready;
  logic                                      res_valid;
  logic    [          LANES-1:0]             res_lane;
  logic    [          LANES-1:0]             res_query;
  logic    [          LANES-1:0]             res_tree;
  logic    [          LANES-1:0][ADDR_W-1:0] res_node;
  logic    [          LANES-1:0][SLOT_W-1:0] res_slot;
  logic    [          LANES-1:0]             res_active;
  logic    [          LANES-1:0]             res_capped_odd;
  logic    [          LANES-1:0][ADDR_W-1:0] res_root;
  logic    [          LANES-1:0][ADDR_W-1:0] res_other;
  logic                                      idle;
  logic    [          BANKS-1:0]             set_valid;

  // Reference state, changed in lane order when a group is accepted
  logic    [        ENTRIES-1:0][ADDR_W-1:0] parent_r;
  logic    [        ENTRIES-1:0][ADDR_W-1:0] size_r;
  logic    [        ENTRIES-1:0]             parity_r;
  logic    [        ENTRIES-1:0]             capped_r;
  expect_t [          QUEUE-1:0]             queue_r;
  logic    [$clog2(QUEUE+1)-1:0]             count_r;
  logic    [          AGE_W-1:0]             age_r;
  logic    [          AGE_W-1:0]             streak_r;
  expect_t                                   want;
  logic    [        ENTRIES-1:0][ADDR_W-1:0] parent_nxt;
  logic    [        ENTRIES-1:0][ADDR_W-1:0] size_nxt;
  logic    [        ENTRIES-1:0]             parity_nxt;
  logic    [        ENTRIES-1:0]             capped_nxt;
  logic    [        EPOCH_W-1:0]             epoch_first_r;
  logic    [         ADDR_W-1:0]             cap_first_r;
  logic                                      accept;
  logic                                      retire;
  logic                                      match;

  // Reset, clear pass, defects, then requests
  assign rst_n       = (cycle_r != 0);
  assign clear_valid = (cycle_r >= 1) && (cycle_r < 1 + BANK_WORDS / 2);
  assign clear_word  = BANK_ADDR_W'(cycle_r - 1);
  assign set_phase   = (cycle_r == SETUP_CYCLES - 1);
  assign setup       = (cycle_r < SETUP_CYCLES);
  assign req_valid   = i_req_valid && !setup;
  assign accept      = req_valid && req_ready;
  assign retire      = res_valid && i_res_ready;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      set_valid[b] = set_phase && i_set_valid[b] && i_set_node[b] < BOUNDARY
          && i_set_node[b][1:0] == 2'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_start_n) begin
      cycle_r <= '0;
    end else if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

`ifdef FORMAL
  // The proof starts in reset, so the start input stays high
  initial cycle_r = '0;

  always_comb begin
    assume (i_start_n);
  end
`endif

  amb_root #(
      .LANES         (LANES),
      .ADDR_W        (ADDR_W),
      .NODES         (NODES),
      .BOUNDARY_INDEX(NODES)
  ) u_root (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_epoch         (i_epoch),
      .i_cluster_cap   (i_cluster_cap),
      .i_flush         (1'b0),
      .i_clear_valid   (clear_valid),
      .i_clear_word    (clear_word),
      .i_scrub_valid   (1'b0),
      .i_scrub_word    ('0),
      .i_scrub_epoch   (i_epoch),
      .i_set_valid     (set_valid),
      .i_set_node      (i_set_node),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req_lane      (i_req_lane),
      .i_req_query     (i_req_query),
      .i_req_u         (i_req_u),
      .i_req_v         (i_req_v),
      .i_req_slot      (i_req_slot),
      .o_res_valid     (res_valid),
      .i_res_ready     (i_res_ready),
      .o_res_lane      (res_lane),
      .o_res_query     (res_query),
      .o_res_tree      (res_tree),
      .o_res_node      (res_node),
      .o_res_other     (res_other),
      .o_res_slot      (res_slot),
      .o_res_active    (res_active),
      .o_res_capped_odd(res_capped_odd),
      .o_res_root      (res_root),
      .o_idle          (idle)
  );

  // The reference keeps the root of every node, so a find is one lookup
  function automatic logic [ADDR_W-1:0] find(logic [ENTRIES-1:0][ADDR_W-1:0] root_of,
                                             logic [ADDR_W-1:0] node);
    return root_of[node];
  endfunction

  // Apply an accepted group one lane at a time
  always_comb begin
    logic [ADDR_W-1:0] root_u;
    logic [ADDR_W-1:0] root_v;
    logic [ADDR_W-1:0] winner;
    logic [ADDR_W-1:0] loser;
    parent_nxt = parent_r;
    size_nxt   = size_r;
    parity_nxt = parity_r;
    capped_nxt = capped_r;
    want       = '0;
    root_u     = '0;
    root_v     = '0;
    winner     = '0;
    loser      = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      want.lane[lane] = i_req_lane[lane];
      want.node[lane] = i_req_u[lane];
      root_u          = find(parent_nxt, i_req_u[lane]);
      root_v          = find(parent_nxt, i_req_v[lane]);
      want.root[lane] = root_u;
      if (i_req_lane[lane] && i_req_query[lane]) begin
        want.active[lane]     = parity_nxt[root_u] && !capped_nxt[root_u] && root_u != BOUNDARY;
        want.capped_odd[lane] = parity_nxt[root_u] && capped_nxt[root_u] && root_u != BOUNDARY;
      end else if (i_req_lane[lane] && root_u != root_v) begin
        if (root_v == BOUNDARY || (root_u != BOUNDARY && (size_nxt[root_v] > size_nxt[root_u]
            || (size_nxt[root_v] == size_nxt[root_u] && root_v < root_u)))) begin
          winner = root_v;
          loser  = root_u;
        end else begin
          winner = root_u;
          loser  = root_v;
        end
        for (int n = 0; n < ENTRIES; n++) begin
          if (parent_nxt[n] == loser) begin
            parent_nxt[n] = winner;
          end
        end
        size_nxt[winner]   = size_nxt[winner] + size_nxt[loser];
        parity_nxt[winner] = parity_nxt[winner] ^ parity_nxt[loser];
        capped_nxt[winner] = (winner != BOUNDARY) && (size_nxt[winner] > i_cluster_cap);
        want.tree[lane]    = 1'b1;
        want.root[lane]    = winner;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int n = 0; n < ENTRIES; n++) begin
        parent_r[n] <= ADDR_W'(n);
        size_r[n]   <= ADDR_W'(1);
        parity_r[n] <= 1'b0;
        capped_r[n] <= 1'b0;
      end
      count_r  <= '0;
      age_r    <= '0;
      streak_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (set_valid[b]) begin
          parity_r[i_set_node[b]] <= 1'b1;
        end
      end
      if (accept) begin
        parent_r <= parent_nxt;
        size_r   <= size_nxt;
        parity_r <= parity_nxt;
        capped_r <= capped_nxt;
      end
      case ({
        accept, retire
      })
        2'b10: begin
          queue_r[count_r[$clog2(QUEUE)-1:0]] <= want;
          count_r                             <= count_r + 1'b1;
        end
        2'b01: begin
          for (int k = 0; k < QUEUE - 1; k++) begin
            queue_r[k] <= queue_r[k+1];
          end
          count_r <= count_r - 1'b1;
        end
        2'b11: begin
          for (int k = 0; k < QUEUE - 1; k++) begin
            queue_r[k] <= queue_r[k+1];
          end
          queue_r[count_r[$clog2(QUEUE)-1:0]-1'b1] <= want;
        end
        default: ;
      endcase
      age_r    <= (count_r == 0 || retire) ? '0 : (age_r == '1 ? age_r : age_r + 1'b1);
      streak_r <= !i_res_ready ? '0 : (streak_r == '1 ? streak_r : streak_r + 1'b1);
    end
  end

  // Compare a result with the oldest expected group
  always_comb begin
    match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (res_lane[lane] != queue_r[0].lane[lane]) begin
        match = 1'b0;
      end
      if (queue_r[0].lane[lane] && (res_tree[lane] != queue_r[0].tree[lane]
          || res_node[lane] != queue_r[0].node[lane] || res_root[lane] != queue_r[0].root[lane]
          || res_active[lane] != queue_r[0].active[lane]
          || res_capped_odd[lane] != queue_r[0].capped_odd[lane])) begin
        match = 1'b0;
      end
    end
  end

  // The epoch and the cap hold for the whole window
  always_ff @(posedge i_clk) begin
    if (cycle_r == 0) begin
      epoch_first_r <= i_epoch;
      cap_first_r   <= i_cluster_cap;
    end
  end

  always_comb begin
    if (cycle_r != 0) begin
      assume (i_epoch == epoch_first_r);
      assume (i_cluster_cap == cap_first_r);
    end
  end

  // Requests stay within the table, and the first node is never B
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      assume (i_req_u[lane] < BOUNDARY);
      assume (i_req_v[lane] <= BOUNDARY);
    end
  end

  // Properties for the formal tools
  always @(posedge i_clk) begin
    if (rst_n) begin
      assert (!retire || count_r != 0);
      assert (!retire || match);
      assert (count_r < QUEUE);
      assert (!(age_r > AGE_W'(PATIENCE) && streak_r > AGE_W'(PATIENCE)));
    end
  end

  // The same properties for the simulator
`ifndef SYNTHESIS
  p_no_extra_result :
  assert property (@(posedge i_clk) disable iff (!rst_n) retire |-> count_r != 0);

  p_lane_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) retire |-> match);

  p_bounded_flight :
  assert property (@(posedge i_clk) disable iff (!rst_n) count_r < QUEUE);

  p_progress :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !(age_r > AGE_W'(PATIENCE) && streak_r > AGE_W'(PATIENCE)));
`endif

endmodule
