// Union-find decoder of one stabilizer type

module amb_decoder
  import amb_pkg::DIST_W, amb_pkg::NODE_W, amb_pkg::SLOT_W, amb_pkg::EPOCH_W, amb_pkg::NODE_COUNT;
  import amb_pkg::TAG_W, amb_pkg::WEIGHT_W;
  import amb_pkg::layer_load_t, amb_pkg::window_shape_t, amb_pkg::correction_t;
  import amb_pkg::decode_status_e, amb_pkg::DECODE_OK, amb_pkg::DECODE_CAPPED;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::cal_rows_t;
  import amb_pkg::mark_t, amb_pkg::mark_status_t;
#(
    parameter stab_type_e  TYPE  = TYPE_X,
    parameter int unsigned LANES = amb_pkg::LANES
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic           [  DIST_W-1:0] i_distance,
    input  logic           [  NODE_W-1:0] i_cluster_cap,
    input  cal_rows_t                     i_weights,
    input  logic                          i_run,
    input  logic                          i_open,
    input  logic                          i_load_valid,
    output logic                          o_load_ready,
    input  layer_load_t                   i_load,
    input  logic                          i_launch,
    input  window_shape_t                 i_shape,
    input  logic                          i_correlate,
    input  logic           [WEIGHT_W-1:0] i_corr_weight,
    input  logic                          i_marks_end,
    output logic                          o_corr_valid,
    input  logic                          i_corr_ready,
    output correction_t                   o_corr,
    output logic                          o_corr_first,
    output logic                          o_first_done,
    output logic                          o_done,
    output decode_status_e                o_status,
    output logic                          o_busy,
    output logic                          o_init_done,
    output logic           [        15:0] o_passes,
    output logic           [        15:0] o_mark_cycles,
    input  logic                          i_mark_valid,
    input  mark_t                         i_mark,
    output mark_status_t                  o_mark_status
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned PORTS = 2;
  localparam int unsigned BANK_WORDS = NODE_COUNT / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned CLEAR_STEPS = BANK_WORDS / 2;
  localparam int unsigned ENTRY_W = amb_pkg::NODE_ENTRY_W;
  localparam int unsigned EPOCHS = 1 << EPOCH_W;

  // A tag value returns after 2^EPOCH_W windows, so every word is scrubbed within one less. A quota
  // can be paid a window early under the older tag, so it covers a bank in two windows fewer.
  localparam int unsigned SCRUB_QUOTA = (BANK_WORDS + EPOCHS - 3) / (EPOCHS - 2);
  localparam int unsigned QUOTA_W = $clog2(BANK_WORDS + 1);

  localparam int unsigned COUNT_W = 16;

  typedef enum logic [2:0] {
    STATE_CLEAR   = 3'd0,
    STATE_IDLE    = 3'd1,
    STATE_PENDING = 3'd2,
    STATE_GROW    = 3'd3,
    STATE_DRAIN   = 3'd4,
    STATE_PEEL    = 3'd5,
    STATE_MARKS   = 3'd6
  } state_e;

  state_e state_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic flush;
  logic bitmap_clear_r;
  logic [BANK_ADDR_W-1:0] clear_word_r;
  logic clear_valid;
  logic [BANK_ADDR_W-1:0] scrub_word_r;
  logic [QUOTA_W-1:0] scrub_owed_r;
  logic [QUOTA_W-1:0] scrub_carry_r;
  logic [QUOTA_W-1:0] scrub_ahead_r;
  logic scrub_due;
  logic scrub_early;
  logic [EPOCH_W-1:0] scrub_epoch;
  logic scrub_force;
  logic [1:0] scrub_tail_r;
  logic scrub_valid;
  window_shape_t shape_r;
  logic launch;
  logic capped_r;

  // Two passes of a correlated window
  logic correlate_r;
  logic pass_r;
  logic marks_landed;
  logic mark_overflow;
  logic first_end;
  logic second_launch;
  logic grow_launch;
  logic peel_launch;
  logic peel_clear_r;
  logic restart_flush;
  logic [TAG_W-1:0] tag;
  logic [TAG_W-1:0] scrub_tag;
  logic [COUNT_W-1:0] grow_passes;
  logic [COUNT_W-1:0] first_passes_r;
  logic [COUNT_W:0] passes_sum;
  logic [COUNT_W-1:0] mark_cycles_r;
  logic [BANKS-1:0] zero_add_valid;
  logic [BANKS-1:0] mark_node_valid;
  logic [BANKS-1:0][NODE_W-1:0] zero_add_node;
  logic [BANKS-1:0] replay_valid;
  logic [BANKS-1:0][NODE_W-1:0] replay_node;
  logic replay_busy;
  logic [BANKS-1:0][NODE_W-1:0] set_node;

  // Graph store to the other units
  logic graph_load_ready;
  logic load_idle;
  logic [BANKS-1:0] node_valid;
  logic [BANKS-1:0][NODE_W-1:0] node_addr;
  logic [BANKS-1:0] node_defect;
  logic [BANKS-1:0] node_zero;
  logic [BANKS-1:0] set_valid;
  logic [BANKS-1:0][PORTS-1:0] acc_en;
  logic [BANKS-1:0][PORTS-1:0] acc_we;
  logic [BANKS-1:0][PORTS-1:0][BANK_ADDR_W-1:0] acc_word;
  logic [BANKS-1:0][PORTS-1:0][ENTRY_W-1:0] acc_wdata;
  logic [BANKS-1:0][PORTS-1:0][ENTRY_W-1:0] acc_rdata;
  logic [BANKS-1:0][PORTS-1:0] grow_en;
  logic [BANKS-1:0][PORTS-1:0] grow_we;
  logic [BANKS-1:0][PORTS-1:0][BANK_ADDR_W-1:0] grow_word;
  logic [BANKS-1:0][PORTS-1:0][ENTRY_W-1:0] grow_wdata;

  // Marks
  logic mark_qubits;
  logic window_start;
  logic marks_apply;
  logic [BANKS-1:0][PORTS-1:0] mark_en;
  logic [BANKS-1:0][PORTS-1:0] mark_we;
  logic [BANKS-1:0][PORTS-1:0][BANK_ADDR_W-1:0] mark_word;
  logic [BANKS-1:0][PORTS-1:0][ENTRY_W-1:0] mark_wdata;

  // Growth engine and root table
  logic req_valid;
  logic req_ready;
  logic [LANES-1:0] req_lane;
  logic [LANES-1:0] req_query;
  logic [LANES-1:0][NODE_W-1:0] req_u;
  logic [LANES-1:0][NODE_W-1:0] req_v;
  logic [LANES-1:0][SLOT_W-1:0] req_slot;
  logic res_valid;
  logic res_ready;
  logic [LANES-1:0] res_lane;
  logic [LANES-1:0] res_query;
  logic [LANES-1:0] res_tree;
  logic [LANES-1:0][NODE_W-1:0] res_node;
  logic [LANES-1:0][NODE_W-1:0] res_other;
  logic [LANES-1:0][SLOT_W-1:0] res_slot;
  logic [LANES-1:0] res_active;
  logic [LANES-1:0] res_capped_odd;
  logic res_has_tree;
  logic root_idle;
  logic grow_done;
  logic grow_capped;
  logic grow_busy;
  logic [amb_pkg::MAX_LAYERS-1:0][amb_pkg::ANC_SLOTS-1:0] anchor;
  logic [LANES-1:0][NODE_W-1:0] res_root;
  amb_pkg::joined_t [LANES-1:0] res_joined;

  // Peeling engine
  logic tree_ready;
  logic build_idle;
  logic peel_start;
  logic peel_done;

  assign flush     = i_open || !i_run;

  // Defects of the load, or their replay ahead of a second pass
  assign set_valid = (node_valid & node_defect) | replay_valid;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      set_node[b] = replay_valid[b] ? replay_node[b] : node_addr[b];
    end
  end

  // Empty the root table's and the peeling engine's own state between the passes
  // Both are idle then, but the root table keeps the touched roots of the last unions, which a
  // find of pass 2 would take for current.
  assign restart_flush = flush || first_end;

  // Tag the root table and the forest by pass as well as by window
  assign tag           = {epoch_r, pass_r};
  assign scrub_tag     = {scrub_epoch, 1'b0};

  // Clear the wide bitmaps a cycle after a flush or reset
  // The ports reach only this register, not the thousands of bitmap bits behind it. Nothing writes
  // or reads a bitmap in that cycle, which the units under the decoder assert.
  always_ff @(posedge i_clk) begin
    bitmap_clear_r <= !i_rst_n || flush;
  end

  amb_graph #(
      .TYPE(TYPE)
  ) u_graph (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_distance   (i_distance),
      .i_epoch      (epoch_r),
      .i_pass       (pass_r),
      .i_flush      (flush),
      .i_clear_valid(clear_valid),
      .i_clear_word (clear_word_r),
      .i_scrub_valid(scrub_valid),
      .i_scrub_word (scrub_word_r),
      .i_scrub_epoch(scrub_epoch),
      .i_load_valid (i_load_valid && state_r == STATE_IDLE && !scrub_force),
      .o_load_ready (graph_load_ready),
      .i_load       (i_load),
      .o_load_idle  (load_idle),
      .o_node_valid (node_valid),
      .o_node_addr  (node_addr),
      .o_node_defect(node_defect),
      .o_node_zero  (node_zero),
      .i_weights    (i_weights),
      .i_acc_en     (acc_en),
      .i_acc_we     (acc_we),
      .i_acc_word   (acc_word),
      .i_acc_wdata  (acc_wdata),
      .o_acc_rdata  (acc_rdata)
  );

  amb_grow #(
      .TYPE (TYPE),
      .LANES(LANES)
  ) u_grow (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_distance      (i_distance),
      .i_flush         (flush),
      .i_bitmap_clear  (bitmap_clear_r),
      .i_launch        (grow_launch),
      .i_restart       (second_launch),
      .i_shape         (shape_r),
      .i_pass          (pass_r),
      .i_marked        (pass_r && !mark_overflow),
      .i_corr_weight   (i_corr_weight),
      .i_mark_second   (mark_qubits),
      .i_node_valid    (node_valid),
      .i_node_addr     (node_addr),
      .i_node_defect   (node_defect),
      .i_node_zero     (node_zero),
      .i_zero_add_valid(zero_add_valid),
      .i_zero_add_node (zero_add_node),
      .i_replay_start  (first_end),
      .o_replay_valid  (replay_valid),
      .o_replay_node   (replay_node),
      .o_replay_busy   (replay_busy),
      .i_weights       (i_weights),
      .o_acc_en        (grow_en),
      .o_acc_we        (grow_we),
      .o_acc_word      (grow_word),
      .o_acc_wdata     (grow_wdata),
      .i_acc_rdata     (acc_rdata),
      .o_req_valid     (req_valid),
      .i_req_ready     (req_ready),
      .o_req_lane      (req_lane),
      .o_req_query     (req_query),
      .o_req_u         (req_u),
      .o_req_v         (req_v),
      .o_req_slot      (req_slot),
      .i_res_fire      (res_valid && res_ready),
      .i_res_lane      (res_lane),
      .i_res_query     (res_query),
      .i_res_node      (res_node),
      .i_res_active    (res_active),
      .i_res_capped_odd(res_capped_odd),
      .i_res_root      (res_root),
      .i_res_joined    (res_joined),
      .o_anchor        (anchor),
      .o_done          (grow_done),
      .o_capped        (grow_capped),
      .o_busy          (grow_busy),
      .o_passes        (grow_passes)
  );

  // Name the marked qubit in the corrections of pass 1
  assign mark_qubits = correlate_r && !pass_r;

  // Apply the marks once the growth of pass 1 has ended, because the peel does not use the node
  // store, and until pass 2 starts
  assign window_start = (state_r == STATE_IDLE) && i_launch && i_run;
  assign marks_apply  = correlate_r && (((state_r == STATE_DRAIN || state_r == STATE_PEEL) && !pass_r)
      || state_r == STATE_MARKS);

  amb_mark #(
      .TYPE(TYPE)
  ) u_mark (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_distance   (i_distance),
      .i_launch     (window_start),
      .i_enable     (i_correlate),
      .i_layers     (i_shape.layers),
      .i_bottom_open(i_shape.bottom_open),
      .i_mark_valid (i_mark_valid),
      .i_mark       (i_mark),
      .i_marks_end  (i_marks_end),
      .i_apply      (marks_apply),
      .o_landed     (marks_landed),
      .o_status     (o_mark_status),
      .o_acc_en     (mark_en),
      .o_acc_we     (mark_we),
      .o_acc_word   (mark_word),
      .o_acc_wdata  (mark_wdata),
      .i_acc_rdata  (acc_rdata),
      .o_node_valid (mark_node_valid),
      .o_node_addr  (zero_add_node)
  );

  // Share the node store ports between the growth engine and the marks
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        acc_en[b][p]    = grow_en[b][p] || mark_en[b][p];
        acc_we[b][p]    = mark_en[b][p] ? mark_we[b][p] : grow_we[b][p];
        acc_word[b][p]  = mark_en[b][p] ? mark_word[b][p] : grow_word[b][p];
        acc_wdata[b][p] = mark_en[b][p] ? mark_wdata[b][p] : grow_wdata[b][p];
      end
    end
  end

  amb_root #(
      .LANES(LANES),
      .TAG_W(TAG_W)
  ) u_root (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_epoch         (tag),
      .i_cluster_cap   (i_cluster_cap),
      .i_flush         (restart_flush),
      .i_clear_valid   (clear_valid),
      .i_clear_word    (clear_word_r),
      .i_scrub_valid   (scrub_valid),
      .i_scrub_word    (scrub_word_r),
      .i_scrub_epoch   (scrub_tag),
      .i_set_valid     (set_valid),
      .i_set_node      (set_node),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req_lane      (req_lane),
      .i_req_query     (req_query),
      .i_req_u         (req_u),
      .i_req_v         (req_v),
      .i_req_slot      (req_slot),
      .o_res_valid     (res_valid),
      .i_res_ready     (res_ready),
      .o_res_lane      (res_lane),
      .o_res_query     (res_query),
      .o_res_tree      (res_tree),
      .o_res_node      (res_node),
      .o_res_other     (res_other),
      .o_res_slot      (res_slot),
      .o_res_active    (res_active),
      .o_res_capped_odd(res_capped_odd),
      .o_res_root      (res_root),
      .o_res_joined    (res_joined),
      .o_idle          (root_idle)
  );

  // Only groups with a tree edge go to the peeling engine
  assign res_has_tree = (res_tree & res_lane) != '0;
  assign res_ready    = !res_has_tree || tree_ready;

  amb_peel #(
      .TYPE (TYPE),
      .LANES(LANES)
  ) u_peel (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_distance    (i_distance),
      .i_epoch       (tag),
      .i_flush       (restart_flush),
      .i_bitmap_clear(bitmap_clear_r || peel_clear_r),
      .i_launch      (peel_launch),
      .i_shape       (shape_r),
      .i_clear_valid (clear_valid),
      .i_clear_word  (clear_word_r),
      .i_scrub_valid (scrub_valid),
      .i_scrub_word  (scrub_word_r),
      .i_scrub_epoch (scrub_tag),
      .i_set_valid   (set_valid),
      .i_set_node    (set_node),
      .i_tree_valid  (res_valid && res_has_tree),
      .o_tree_ready  (tree_ready),
      .i_tree_lane   (res_lane & res_tree),
      .i_tree_node   (res_node),
      .i_tree_slot   (res_slot),
      .i_tree_other  (res_other),
      .i_start       (peel_start),
      .i_anchor      (anchor),
      .o_corr_valid  (o_corr_valid),
      .i_corr_ready  (i_corr_ready),
      .o_corr        (o_corr),
      .o_done        (peel_done),
      .o_build_idle  (build_idle)
  );

  // Clear pass after reset, then scrub a quota of words in every window
  assign clear_valid = (state_r == STATE_CLEAR);
  // Pay a quota left by an abandoned window before any load of the new one. Its words are
  // rewritten whatever their tag, because the new tag has already come round on them.
  assign scrub_force = (scrub_carry_r != '0);
  assign scrub_epoch = scrub_force ? epoch_r - 1'b1 : epoch_r;
  assign scrub_due   = scrub_force || scrub_owed_r != '0;

  // Pay the next window's quota early once this one is paid, while idle without a load, so that a
  // backlog does not wait for it
  assign scrub_early = !scrub_due && scrub_ahead_r != QUOTA_W'(SCRUB_QUOTA) && state_r == STATE_IDLE
      && !i_load_valid;
  assign scrub_valid = load_idle && !i_open && (scrub_early || (scrub_due
      && ((state_r == STATE_IDLE && (scrub_force || !i_load_valid)) || state_r == STATE_PENDING)));
  assign launch = (state_r == STATE_PENDING) && !scrub_force && (scrub_owed_r == '0) && (scrub_tail_r == '0)
      && load_idle;
  assign peel_start = (state_r == STATE_DRAIN) && root_idle && build_idle && !res_valid;

  // Second pass of a correlated window
  // Pass 1 ends with its last correction, which also starts the defect replay. Its first write
  // comes two cycles later, after the pass bit has changed the tag. Pass 2 starts once the defects
  // are replayed into the root table and the forest under the new tag and every mark for this type
  // has landed.
  assign first_end = (state_r == STATE_PEEL) && peel_done && correlate_r && !pass_r;
  assign second_launch = (state_r == STATE_MARKS) && !replay_busy && marks_landed;
  assign grow_launch = launch || second_launch;
  assign peel_launch = launch || second_launch;

  // Give the nodes of the marks to the zero set of pass 2 when a marked slot weighs 0
  assign zero_add_valid = (i_corr_weight == '0) ? mark_node_valid : '0;
  assign mark_overflow = o_mark_status.overflow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= STATE_CLEAR;
      epoch_r       <= '0;
      clear_word_r  <= '0;
      scrub_word_r  <= '0;
      scrub_owed_r  <= '0;
      scrub_carry_r <= '0;
      scrub_ahead_r <= '0;
      scrub_tail_r  <= '0;
      capped_r      <= 1'b0;
    end else begin
      scrub_tail_r <= {scrub_tail_r[0], scrub_valid};
      if (scrub_valid) begin
        if (scrub_force) begin
          scrub_carry_r <= scrub_carry_r - 1'b1;
        end else if (scrub_owed_r != '0) begin
          scrub_owed_r <= scrub_owed_r - 1'b1;
        end else begin
          scrub_ahead_r <= scrub_ahead_r + 1'b1;
        end
        scrub_word_r <= (scrub_word_r == BANK_ADDR_W'(BANK_WORDS - 1)) ? '0 : scrub_word_r + 1'b1;
      end
      // Carry the unpaid quota of an abandoned window, one full pass at most
      if (i_open && state_r != STATE_CLEAR) begin
        epoch_r       <= epoch_r + 1'b1;
        scrub_owed_r  <= QUOTA_W'(SCRUB_QUOTA) - scrub_ahead_r;
        scrub_ahead_r <= '0;
        if ({1'b0, scrub_carry_r} + {1'b0, scrub_owed_r} >= (QUOTA_W + 1)'(BANK_WORDS)) begin
          scrub_carry_r <= QUOTA_W'(BANK_WORDS);
        end else begin
          scrub_carry_r <= scrub_carry_r + scrub_owed_r;
        end
      end

      case (state_r)
        STATE_CLEAR: begin
          clear_word_r <= clear_word_r + 1'b1;
          if (clear_word_r == BANK_ADDR_W'(CLEAR_STEPS - 1)) begin
            state_r <= STATE_IDLE;
          end
        end
        STATE_IDLE: begin
          if (i_launch && i_run) begin
            state_r <= STATE_PENDING;
          end
        end
        STATE_MARKS: begin
          if (second_launch) begin
            state_r <= STATE_GROW;
          end
        end
        STATE_PENDING: begin
          if (launch) begin
            state_r <= STATE_GROW;
          end
        end
        STATE_GROW: begin
          if (grow_done) begin
            capped_r <= grow_capped;
            state_r  <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (peel_start) begin
            state_r <= STATE_PEEL;
          end
        end
        default: begin
          if (first_end) begin
            state_r <= STATE_MARKS;
          end else if (peel_done) begin
            state_r <= STATE_IDLE;
          end
        end
      endcase
      if (!i_run && state_r != STATE_CLEAR) begin
        state_r <= STATE_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_launch) begin
      shape_r <= i_shape;
    end
  end

  // Pass sequence of a correlated window
  // The pass bit changes only while the root table and the forest are idle, between the last
  // correction of pass 1 and the replay of the defects. It returns to 0 when the window is done,
  // so that an early scrub writes under the tag of pass 1, and when a window opens.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pass_r       <= 1'b0;
      peel_clear_r <= 1'b0;
    end else begin
      peel_clear_r <= first_end;
      if (first_end) begin
        pass_r <= 1'b1;
      end else if (o_done) begin
        pass_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      correlate_r <= 1'b0;
    end else if (state_r == STATE_IDLE && i_launch) begin
      correlate_r <= i_correlate;
    end
  end

  // Count the passes of both decodes, and the cycles between them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_passes_r <= '0;
      mark_cycles_r  <= '0;
    end else begin
      if (launch) begin
        first_passes_r <= '0;
        mark_cycles_r  <= '0;
      end else if (state_r == STATE_MARKS && mark_cycles_r != '1) begin
        mark_cycles_r <= mark_cycles_r + 1'b1;
      end
      if (first_end) begin
        first_passes_r <= grow_passes;
      end
    end
  end

  assign passes_sum    = {1'b0, first_passes_r} + {1'b0, grow_passes};
  assign o_passes      = passes_sum[COUNT_W] ? '1 : passes_sum[COUNT_W-1:0];
  assign o_mark_cycles = mark_cycles_r;

  assign o_load_ready  = graph_load_ready && (state_r == STATE_IDLE) && !scrub_force;
  assign o_corr_first  = o_corr_valid && correlate_r && !pass_r;
  assign o_first_done  = first_end;
  assign o_done        = (state_r == STATE_PEEL) && peel_done && !first_end;
  assign o_status      = capped_r ? DECODE_CAPPED : DECODE_OK;
  assign o_busy        = (state_r != STATE_IDLE) && (state_r != STATE_CLEAR);
  assign o_init_done   = (state_r != STATE_CLEAR);

  // Assertions
`ifndef SYNTHESIS
  a_launch_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch && i_run |-> state_r == STATE_IDLE)
  else $error("decoder launched while busy or initializing");

  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_ready |-> state_r == STATE_IDLE)
  else $error("decoder took a layer while busy");

  a_open_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open |-> state_r == STATE_IDLE && !o_busy)
  else $error("decoder window opened while busy");

  // The bitmaps cleared late are idle in the cycle of their clear
  a_bitmap_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bitmap_clear_r |-> (state_r == STATE_IDLE || state_r == STATE_CLEAR) && !launch && !peel_start
      && !o_corr_valid)
  else $error("decoder busy in the cycle of the late bitmap clear");

  a_done_with_peel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_corr_valid)
  else $error("decoder done with corrections still queued");

  a_ports_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grow_en & mark_en) == '0)
  else $error("growth engine and marks on one node store port");

  a_grow_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_IDLE && i_run |-> !grow_busy)
  else $error("growth engine busy while the decoder is idle");

  // A tag of the root table and the forest returns only after 2^EPOCH_W windows, with two per
  // window as with one, because the scrubber rewrites words only under the tag of pass 1
  a_scrub_first_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_valid || clear_valid || (node_valid & node_defect) != '0 |-> !pass_r)
  else $error("scrub, clear or load defect write under the tag of a second pass");

  a_pass_change_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_end |-> root_idle && !res_valid && !grow_busy && !o_corr_valid)
  else $error("second pass tag taken while the root table or the growth engine was busy");

  a_second_only_correlated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_r || state_r == STATE_MARKS |-> correlate_r)
  else $error("second pass without correlation");

  a_replay_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_valid != '0 |-> state_r == STATE_MARKS && (node_valid & node_defect) == '0)
  else $error("defect replay outside the gap between the passes");

  a_one_second_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_end |-> !pass_r)
  else $error("more than two passes in a window");

  a_quota_covers_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SCRUB_QUOTA * (EPOCHS - 2) >= BANK_WORDS && TAG_W == EPOCH_W + 1)
  else $error("scrub quota does not cover a bank before a tag returns");

  // An early scrub pays at most one window ahead, and only outside a window's decode
  a_scrub_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_ahead_r <= QUOTA_W'(SCRUB_QUOTA))
  else $error("scrub paid more than one window ahead");

  a_scrub_early_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_early && scrub_valid |-> state_r == STATE_IDLE && !pass_r && scrub_owed_r == '0)
  else $error("early scrub during a decode or with a quota owed");
`endif

endmodule
