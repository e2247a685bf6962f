// Decoder unit testbench

`ifndef DEC_TYPE
`define DEC_TYPE 0
`endif
`ifndef DEC_LANES
`define DEC_LANES 4
`endif

module tb_decoder;
  import amb_pkg::*;

  localparam int unsigned CAP_W = NODE_W;
  localparam int unsigned CORR_W = $bits(correction_t);
  localparam int unsigned INIT_CYCLES_MAX = 20_000;
  localparam int unsigned WINDOW_CYCLES_MAX = 200_000;
  localparam int unsigned ABANDON_CYCLES_MAX = 400;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned PASSES_W = 16;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic           [  DIST_W-1:0] distance;
  logic           [   CAP_W-1:0] cluster_cap;
  logic                          run;
  logic                          open;
  logic                          load_valid;
  logic                          load_ready;
  layer_load_t                   load;
  logic                          launch;
  window_shape_t                 shape;
  logic                          corr_valid;
  logic                          corr_ready;
  correction_t                   corr;
  logic                          done;
  decode_status_e                status;
  logic                          busy;
  logic                          init_done;
  cal_rows_t                     weights;
  logic           [PASSES_W-1:0] passes;
  logic                          correlate;
  logic           [WEIGHT_W-1:0] corr_weight;
  logic                          marks_end;
  logic                          corr_first;
  logic                          first_done;
  logic           [PASSES_W-1:0] mark_cycles;
  logic                          mark_valid;
  mark_t                         mark;
  mark_status_t                  mark_status;

  tb_grow_rate #(
      .LANES(`DEC_LANES)
  ) u_grow_rate (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_growing          (u_dut.state_r == 3'd3),
      .i_phase            (u_dut.u_grow.u_ctrl.phase_r),
      .i_take             (u_dut.u_grow.u_ctrl.scan_take),
      .i_lane             (u_dut.u_grow.u_ctrl.scan_lane),
      .i_scan_valid       (u_dut.u_grow.u_ctrl.scan_valid),
      .i_query_done       (u_dut.u_grow.u_ctrl.query_done),
      .i_limit_idle       (u_dut.u_grow.u_ctrl.limit_idle),
      .i_pipe_idle        (u_dut.u_grow.u_ctrl.i_pipe_idle),
      .i_limit_stage_valid(u_dut.u_grow.u_ctrl.u_limit.limit_stage_valid_r),
      .i_req_valid        (u_dut.u_grow.u_ctrl.o_req_valid),
      .i_req_ready        (u_dut.u_grow.u_ctrl.i_req_ready),
      .i_root_union_idle  (u_dut.u_root.union_idle),
      .i_res_fire         (u_dut.u_grow.u_ctrl.i_res_fire),
      .i_res_lane         (u_dut.u_grow.u_ctrl.i_res_lane),
      .i_res_query        (u_dut.u_grow.u_ctrl.i_res_query),
      .i_res_node         (u_dut.u_grow.u_ctrl.i_res_node),
      .i_res_root         (u_dut.u_grow.u_ctrl.i_res_root),
      .i_union_fire       (u_dut.u_root.resolve_fire),
      .i_union_write      (u_dut.u_root.new_write_valid),
      .i_union_addr       (u_dut.u_root.new_write_addr)
  );

`ifndef AMB_RAM_MACROS
  // Check each frontier against the root table's words
  logic [3:0][NODE_COUNT/4-1:0][TAG_W+2*NODE_W+1:0] root_table;

  for (genvar bank = 0; bank < 4; bank++) begin : g_root_bank
    for (genvar word = 0; word < NODE_COUNT / 4; word++) begin : g_root_word
      assign root_table[bank][word] = u_dut.u_root.u_banks.g_bank[bank].u_ram.g_array.memory_r[word];
    end
  end

  tb_front_check u_front_check (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (u_dut.flush),
      .i_check     (u_dut.u_grow.u_ctrl.grow_start || u_dut.u_grow.u_ctrl.o_done),
      .i_cand      (u_dut.u_grow.u_ctrl.u_bitmaps.cand_r),
      .i_front     (u_dut.u_grow.u_ctrl.u_bitmaps.front_r),
      .i_anchor    (u_dut.u_grow.u_ctrl.u_bitmaps.anchor_r),
      .i_epoch     (u_dut.u_root.epoch_r),
      .i_table_busy(!u_dut.u_root.union_idle),
      .i_table     (root_table)
  );

  // Give every root-table word that pass 1 left under its own tag the entry of a node in B's
  // cluster at the start of pass 2. A pass-2 find that takes such a word for current then puts
  // the node into B, which changes the corrections, so a stale read anywhere fails the test.
  typedef struct packed {
    logic [TAG_W-1:0]  epoch;
    logic [NODE_W-1:0] parent;
    logic [NODE_W-1:0] size;
    logic              parity;
    logic              capped;
  } root_entry_t;

  int                      poison_stale;
  int unsigned             poisoned_words = 0;
  int unsigned             poisoned_windows = 0;
  logic        [TAG_W-1:0] first_tag;
  logic                    poison_pulse = 1'b0;
  logic                    second_seen_r = 1'b0;
  int unsigned             poisoned_bank        [4];

  initial begin
    if (!$value$plusargs("poison_stale=%d", poison_stale)) poison_stale = 0;
  end

  // Take the tag of pass 1 with its last pulse, and poison once the pass bit is set
  always @(negedge clk) begin
    if (first_done) first_tag = u_dut.u_root.epoch_r;
    poison_pulse  = poison_stale != 0 && rst_n && u_dut.pass_r && !second_seen_r;
    second_seen_r = rst_n && u_dut.pass_r;
  end

  for (genvar bank = 0; bank < 4; bank++) begin : g_poison_bank
    always @(negedge clk) begin
      root_entry_t entry;
      #1;
      if (poison_pulse) begin
        for (int word = 0; word < NODE_COUNT / 4; word++) begin
          entry = root_entry_t'(u_dut.u_root.u_banks.g_bank[bank].u_ram.g_array.memory_r[word]);
          if (entry.epoch == first_tag) begin
            entry.parent = BOUNDARY_NODE;
            entry.size = NODE_W'(NODE_COUNT - 1);
            entry.parity = 1'b1;
            entry.capped = 1'b0;
            u_dut.u_root.u_banks.g_bank[bank].u_ram.g_array.memory_r[word] = entry;
            poisoned_bank[bank]++;
          end
        end
        if (bank == 0) poisoned_windows++;
      end
    end
  end
`endif

  amb_decoder #(
      .TYPE (stab_type_e'(`DEC_TYPE)),
      .LANES(`DEC_LANES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_distance   (distance),
      .i_cluster_cap(cluster_cap),
      .i_run        (run),
      .i_open       (open),
      .i_load_valid (load_valid),
      .o_load_ready (load_ready),
      .i_load       (load),
      .i_launch     (launch),
      .i_shape      (shape),
      .i_correlate  (correlate),
      .i_corr_weight(corr_weight),
      .i_marks_end  (marks_end),
      .i_weights    (weights),
      .o_corr_valid (corr_valid),
      .i_corr_ready (corr_ready),
      .o_corr       (corr),
      .o_corr_first (corr_first),
      .o_first_done (first_done),
      .o_mark_cycles(mark_cycles),
      .o_done       (done),
      .o_status     (status),
      .o_passes     (passes),
      .o_busy       (busy),
      .o_init_done  (init_done),
      .i_mark_valid (mark_valid),
      .i_mark       (mark),
      .o_mark_status(mark_status)
  );

  always #5 clk = ~clk;

  // Growth scan probes, with the phase code that tb_grow_rate uses
  localparam logic [2:0] PHASE_GROW = 3'd3;
  logic in_scan;
  logic scan_take;
  assign in_scan   = (u_dut.u_grow.u_ctrl.phase_r == PHASE_GROW);
  assign scan_take = u_dut.u_grow.u_ctrl.scan_take;

  // Run settings
  int                            ready_percent;
  int                            abandon_every;
  int                            reset_every;
  int                            mean_budget;
  int                            max_budget;
  int                            min_scan_flushes;
  int                            correlated;
  int                            mark_port;
  int                            edges;
  int                            open_flush;
  int                            late_weights;
  string                         vectors;
  string                         cycles_file;

  // Scoreboard state
  int                            errors = 0;
  int                            cycle = 0;
  int                            window_cycles = 0;
  bit                            decoding = 1'b0;
  bit                            quiet = 1'b0;
  int                            launch_cycle;
  int                            first_corr_cycle;
  int                            done_cycle;
  logic           [  CORR_W-1:0] seen                   [$];
  logic           [  CORR_W-1:0] seen_first             [$];
  bit                            first_seen;
  decode_status_e                first_status_seen;
  logic           [PASSES_W-1:0] first_passes_seen;
  int                            first_cycle;
  longint                        mark_cycles_sum = 0;
  longint                        first_cycles_sum = 0;
  longint                        second_cycles_sum = 0;
  int                            correlated_windows = 0;
  int                            stale_checks = 0;
  bit                            done_seen;
  bit                            marks_busy = 1'b0;
  mark_status_t                  done_marks;
  decode_status_e                done_status;
  logic           [PASSES_W-1:0] done_passes;
  bit                            passes_held;
  int                            flushes = 0;
  int                            scan_flushes = 0;
  int                            launches = 0;
  int                            launch_gap = -1;

  // Timing by window kind
  int                            kind_windows           [string];
  longint                        kind_decode_sum        [string];
  int                            kind_decode_max        [string];
  longint                        kind_load_sum          [string];
  longint                        kind_first_sum         [string];
  int                            kind_decode_all        [string] [$];

  // Count cycles on the falling edge, so that every process reads one value at the rising edge
  always @(negedge clk) begin
    cycle++;
    window_cycles++;
  end

  // Count the cycles of each peel, by pass
  int peel_start_cycle = -1;
  int peel_cycles           [2][$];

  always @(posedge clk) begin
    if (!rst_n || !run || open) begin
      peel_start_cycle = -1;
    end else begin
      if (u_dut.peel_start) begin
        peel_start_cycle = cycle;
      end
      if (u_dut.peel_done && peel_start_cycle >= 0) begin
        peel_cycles[u_dut.pass_r].push_back(cycle - peel_start_cycle);
        peel_start_cycle = -1;
      end
    end
  end

  // Stop a hung window
  always @(posedge clk) begin
    if (window_cycles > WINDOW_CYCLES_MAX) begin
      $display("FAIL: watchdog, %0d cycles in one window", window_cycles);
      $fatal(1, "watchdog");
    end
  end

  // Drive correction backpressure
  always @(posedge clk) begin
    corr_ready <= ($urandom_range(99) < ready_percent);
  end

  // Collect corrections and the done pulse
  always @(posedge clk) begin
    if (rst_n && run) begin
      if (corr_valid && corr_ready) begin
        if (!decoding) begin
          errors++;
          $error("correction %p outside a decode", corr);
        end
        if (corr_first) begin
          if (!correlate || first_seen) begin
            errors++;
            $error("pass-1 correction %p outside pass 1 of a correlated window", corr);
          end
          seen_first.push_back(corr);
        end else begin
          if (correlate && !first_seen) begin
            errors++;
            $error("correction %p of pass 2 before the end of pass 1", corr);
          end
          if (seen.size() == 0) begin
            first_corr_cycle = cycle;
          end
          seen.push_back(corr);
        end
      end
      if (first_done) begin
        if (!decoding || !correlate || first_seen) begin
          errors++;
          $error("o_first_done outside pass 1 of a correlated window");
        end
        first_seen        = 1'b1;
        first_status_seen = status;
        first_passes_seen = passes;
        first_cycle       = cycle;
      end
      if (done) begin
        if (!decoding || (correlate && !first_seen)) begin
          errors++;
          $error("done outside a decode, or before the end of pass 1");
        end
        done_seen   = 1'b1;
        done_marks  = mark_status;
        done_status = status;
        done_passes = passes;
        done_cycle  = cycle;
      end
    end
  end

  // Check that an abandoned window keeps no output, whatever run is
  always @(posedge clk) begin
    if (rst_n && quiet && (corr_valid || done || busy)) begin
      errors++;
      $error("output while the window is abandoned: valid %b done %b busy %b", corr_valid, done,
             busy);
    end
  end

  // Check that a stalled correction holds
  always @(posedge clk) begin
    if (rst_n && run && !open && corr_valid && !corr_ready) begin
      correction_t held;
      held = corr;
      @(posedge clk);
      if (rst_n && run && (!corr_valid || corr !== held)) begin
        errors++;
        $error("stalled correction %p changed to valid %b %p", held, corr_valid, corr);
      end
    end
  end

  // Window contents
  int                       window_index;
  string                    kind;
  int                       d;
  int                       layer_count;
  int                       bottom_open;
  int                       top_open;
  int                       cap;
  int                       expect_status;
  int                       expect_count;
  int                       defects;
  int                       growth_rounds;
  int                       tree_edges;
  int                       expect_passes;
  cal_rows_t                window_weights;
  layer_load_t              layers             [MAX_LAYERS];
  logic        [CORR_W-1:0] expected           [         $];

  // Pass 1 and the marks of a correlated window
  int                       window_corr_weight;
  int                       first_status;
  int                       first_count;
  int                       first_passes;
  int                       mark_overflow;
  logic        [CORR_W-1:0] expected_marked    [         $];
  int                       mark_node          [         $];
  int                       mark_bit           [         $];
  int                       zero_node          [         $];
  mark_t                    sent_marks         [         $];
  int                       mark_applied;

  task automatic read_window(int handle);
    int                           number;
    int                           fields;
    int                           corr_kind;
    int                           corr_layer;
    int                           corr_index;
    logic        [   MAX_ANC-1:0] events;
    logic        [ 2*MAX_ANC-1:0] time_code;
    logic        [2*MAX_DATA-1:0] space_code;
    correction_t                  entry;

    fields = $fscanf(
        handle,
        " W %d %s %d %d %d %d %d %d %d %d %d %d %d",
        window_index,
        kind,
        d,
        layer_count,
        bottom_open,
        top_open,
        cap,
        expect_status,
        expect_count,
        defects,
        growth_rounds,
        tree_edges,
        expect_passes
    );
    if (fields != 13 || layer_count < 1 || layer_count > MAX_LAYERS) begin
      $display("FAIL: malformed window header after window %0d", window_index);
      $fatal(1, "bad vectors");
    end
    fields = $fscanf(handle, " R %h", window_weights);
    if (fields != 1) begin
      $display("FAIL: malformed weight rows of window %0d", window_index);
      $fatal(1, "bad vectors");
    end
    for (int k = 0; k < layer_count; k++) begin
      fields = $fscanf(handle, " L %d %h %h %h", number, events, time_code, space_code);
      if (fields != 4 || number != k) begin
        $display("FAIL: malformed layer %0d of window %0d", k, window_index);
        $fatal(1, "bad vectors");
      end
      layers[k].layer      = LAYER_W'(k);
      layers[k].events     = events;
      layers[k].time_code  = time_code;
      layers[k].space_code = space_code;
    end
    expected.delete();
    for (int k = 0; k < expect_count; k++) begin
      fields = $fscanf(handle, " C %d %d %d", corr_kind, corr_layer, corr_index);
      if (fields != 3) begin
        $display("FAIL: malformed correction %0d of window %0d", k, window_index);
        $fatal(1, "bad vectors");
      end
      entry.kind  = corr_kind_e'(corr_kind);
      entry.layer = LAYER_W'(corr_layer);
      entry.index = DATA_W'(corr_index);
      expected.push_back(entry);
    end
    if (correlated != 0) begin
      read_passes(handle);
    end
  endtask

  // Read pass 1's corrections, the mark bits and the zero set additions of a correlated window
  task automatic read_passes(int handle);
    int          fields;
    int          writes;
    int          zeros;
    int          corr_kind;
    int          corr_layer;
    int          corr_index;
    int          marked_index;
    int          sent_count;
    int          layer;
    int          qubit;
    int          node;
    int          bit_index;
    correction_t entry;
    fields = $fscanf(
        handle,
        " P %d %d %d %d %d %d %d %d %d",
        window_corr_weight,
        first_status,
        first_count,
        first_passes,
        mark_overflow,
        writes,
        zeros,
        sent_count,
        mark_applied
    );
    if (fields != 9) begin
      $display("FAIL: malformed pass line of window %0d", window_index);
      $fatal(1, "bad vectors");
    end
    expected_marked.delete();
    mark_node.delete();
    mark_bit.delete();
    zero_node.delete();
    sent_marks.delete();
    for (int k = 0; k < first_count; k++) begin
      fields = $fscanf(handle, " F %d %d %d %d", corr_kind, corr_layer, corr_index, marked_index);
      if (fields != 4) begin
        $display("FAIL: malformed pass-1 correction %0d of window %0d", k, window_index);
        $fatal(1, "bad vectors");
      end
      entry.kind  = corr_kind_e'(corr_kind);
      entry.layer = LAYER_W'(corr_layer);
      entry.index = DATA_W'(marked_index);
      expected_marked.push_back(entry);
    end
    for (int k = 0; k < writes; k++) begin
      fields = $fscanf(handle, " K %d %d", node, bit_index);
      if (fields != 2) begin
        $display("FAIL: malformed mark %0d of window %0d", k, window_index);
        $fatal(1, "bad vectors");
      end
      mark_node.push_back(node);
      mark_bit.push_back(bit_index);
    end
    for (int k = 0; k < zeros; k++) begin
      fields = $fscanf(handle, " Z %d", node);
      if (fields != 1) begin
        $display("FAIL: malformed zero node %0d of window %0d", k, window_index);
        $fatal(1, "bad vectors");
      end
      zero_node.push_back(node);
    end
    for (int k = 0; k < sent_count; k++) begin
      fields = $fscanf(handle, " M %d %d", layer, qubit);
      if (fields != 2) begin
        $display("FAIL: malformed sent mark %0d of window %0d", k, window_index);
        $fatal(1, "bad vectors");
      end
      sent_marks.push_back({LAYER_W'(layer), DATA_W'(qubit)});
    end
  endtask

  // Send the marks through the decoder's mark port, one a cycle with random gaps, from a random
  // cycle of pass 1, then end them
  // Drive each mark signal once a cycle, because two nonblocking writes of one signal in a time
  // step were seen to lose the mark under Verilator
  // A sender stops once its launch is no longer the latest, so that a sender of an abandoned window
  // never drives the marks of the next one
  task automatic send_marks(int launch_id);
    int k;
    int delay;
    if (edges != 0 && $urandom_range(2) == 0) begin
      delay = $urandom_range(1, 3);
    end else begin
      delay = $urandom_range(2, 40);
    end
    idle_cycles(delay);
    k = 0;
    while (k < sent_marks.size() && run && decoding && launch_id == launches) begin
      if ($urandom_range(3) == 0) begin
        mark_valid <= 1'b0;
      end else begin
        mark_valid <= 1'b1;
        mark       <= sent_marks[k];
        k++;
      end
      @(posedge clk);
    end
    mark_valid <= 1'b0;
    marks_end  <= run && decoding && launch_id == launches;
    @(posedge clk);
    marks_end <= 1'b0;
  endtask

  // Stand in for the mark unit between the passes: set each mark bit by a read-modify-write through
  // the node store's first port, add the zero nodes, hold the overflow, then end the marks
  task automatic apply_marks();
    typedef logic [NODE_ENTRY_W-1:0] word_t;
    logic        [3:0][       1:0]                   enable;
    logic        [3:0][       1:0]                   write;
    node_entry_t                                     entry;
    logic        [3:0][       1:0][NODE_ENTRY_W-1:0] data;
    logic        [3:0][       1:0][             8:0] word;
    logic        [3:0]                               zero_valid;
    logic        [3:0][NODE_W-1:0]                   zero_node_bus;
    int                                              bank;
    marks_busy = 1'b1;
    @(negedge clk);
    if (mark_overflow != 0) begin
      force u_dut.mark_overflow = 1'b1;
    end
    for (int k = 0; k < mark_node.size(); k++) begin
      bank            = mark_node[k] % 4;
      enable          = '0;
      write           = '0;
      word            = '0;
      data            = '0;
      enable[bank][0] = 1'b1;
      word[bank][0]   = 9'(mark_node[k] / 4);
      force u_dut.mark_en = enable;
      force u_dut.mark_we = write;
      force u_dut.mark_word = word;
      @(negedge clk);
      entry = u_dut.acc_rdata[bank][0];
      if (mark_bit[k] == 5) begin
        entry.mark2 = 1'b1;
      end else begin
        entry.mark[mark_bit[k]] = 1'b1;
      end
      write[bank][0] = 1'b1;
      data[bank][0]  = entry;
      force u_dut.mark_we = write;
      force u_dut.mark_wdata = data;
      @(negedge clk);
      release u_dut.mark_en;
      release u_dut.mark_we;
      release u_dut.mark_word;
      release u_dut.mark_wdata;
    end
    for (int k = 0; k < zero_node.size(); k++) begin
      zero_valid                    = '0;
      zero_node_bus                 = '0;
      zero_valid[zero_node[k]%4]    = 1'b1;
      zero_node_bus[zero_node[k]%4] = NODE_W'(zero_node[k]);
      force u_dut.zero_add_valid = zero_valid;
      force u_dut.zero_add_node = zero_node_bus;
      @(negedge clk);
    end
    release u_dut.zero_add_valid;
    release u_dut.zero_add_node;
    marks_end <= 1'b1;
    @(posedge clk);
    marks_end <= 1'b0;
    marks_busy = 1'b0;
  endtask

  // Apply the marks once pass 1 has ended
  always begin
    @(posedge clk);
    if (correlated != 0 && mark_port == 0 && rst_n && run && first_done) begin
      apply_marks();
    end
  end

  // Check every node store read of pass 2 that no growth write of pass 2 has reached: its counts
  // and fused flags must read as zero, whatever pass 1 left in the word
  bit                   written_second[4][NODE_COUNT/4];
  logic [3:0][1:0]      probe_read_r;
  logic [3:0][1:0][8:0] probe_word_r;
  logic [3:0][1:0]      probe_fresh_r;

  always @(posedge clk) begin
    node_entry_t entry;
    for (int b = 0; b < 4; b++) begin
      for (int p = 0; p < 2; p++) begin
        if (probe_read_r[b][p] && probe_fresh_r[b][p]) begin
          entry = u_dut.acc_rdata[b][p];
          stale_checks++;
          if (entry.count != '0 || entry.fused != '0) begin
            errors++;
            $error("pass 2 read a stale pass-1 entry of node %0d: counts %h fused %b",
                   probe_word_r[b][p] * 4 + b, entry.count, entry.fused);
          end
        end
      end
    end
    if (!rst_n || u_dut.second_launch) begin
      foreach (written_second[b, w]) written_second[b][w] = 1'b0;
    end
    probe_read_r  <= '0;
    probe_fresh_r <= '0;
    if (rst_n && u_dut.pass_r && u_dut.state_r != 3'd6 && !u_dut.flush) begin
      for (int b = 0; b < 4; b++) begin
        for (int p = 0; p < 2; p++) begin
          if (u_dut.acc_en[b][p] && !u_dut.acc_we[b][p]) begin
            probe_read_r[b][p]  <= 1'b1;
            probe_word_r[b][p]  <= u_dut.acc_word[b][p];
            probe_fresh_r[b][p] <= !written_second[b][u_dut.acc_word[b][p]];
          end
        end
      end
      for (int b = 0; b < 4; b++) begin
        for (int p = 0; p < 2; p++) begin
          if (u_dut.acc_en[b][p] && u_dut.acc_we[b][p]) begin
            written_second[b][u_dut.acc_word[b][p]] = 1'b1;
          end
        end
      end
    end
  end

  task automatic idle_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait for the clear pass that follows a reset
  task automatic reset_decoder();
    passes_held = 1'b0;
    rst_n <= 1'b0;
    run   <= 1'b0;
    idle_cycles(RESET_CYCLES);
    decoding = 1'b0;
    rst_n <= 1'b1;
    window_cycles = 0;
    @(posedge clk);
    while (!init_done) begin
      if (window_cycles > INIT_CYCLES_MAX) begin
        $display("FAIL: no o_init_done %0d cycles after reset", INIT_CYCLES_MAX);
        $fatal(1, "init");
      end
      @(posedge clk);
    end
    run <= 1'b1;
    @(posedge clk);
  endtask

  // Open the window and load its layers, with random gaps
  task automatic load_window(output int load_cycles);
    int start;
    start = cycle;
    open <= 1'b1;
    @(posedge clk);
    open <= 1'b0;
    for (int k = 0; k < layer_count; k++) begin
      while ($urandom_range(
          7
      ) == 0) begin
        load_valid <= 1'b0;
        @(posedge clk);
      end
      load_valid <= 1'b1;
      load       <= layers[k];
      @(posedge clk);
      while (!load_ready) begin
        @(posedge clk);
      end
    end
    load_valid <= 1'b0;
    load       <= '0;
    load_cycles = cycle - start;
  endtask

  task automatic start_decode();
    window_shape_t next_shape;
    next_shape.layers      = LAYER_W'(layer_count);
    next_shape.bottom_open = bottom_open[0];
    next_shape.top_open    = top_open[0];
    idle_cycles((launch_gap < 0) ? $urandom_range(2) : launch_gap);

    // Check that the last window's pass count was held until this launch
    if (passes_held && passes !== done_passes) begin
      errors++;
      $error("o_passes changed from %0d to %0d before the launch of window %0d", done_passes,
             passes, window_index);
    end
    passes_held = 1'b0;
    seen.delete();
    seen_first.delete();
    done_seen        = 1'b0;
    first_seen       = 1'b0;
    first_corr_cycle = -1;
    quiet            = 1'b0;
    // Release only what the stand-in forced
    if (correlated != 0 && mark_port == 0) begin
      release u_dut.mark_overflow;
    end
    launch      <= 1'b1;
    shape       <= next_shape;
    correlate   <= (correlated != 0);
    corr_weight <= WEIGHT_W'(window_corr_weight);
    @(posedge clk);
    launch <= 1'b0;
    decoding     = 1'b1;
    launch_cycle = cycle;
    launches++;
    if (correlated != 0 && mark_port != 0) begin
      fork
        send_marks(launches);
      join_none
    end
  endtask

  // Drop run or reset in mid-decode, then check that nothing comes out
  task automatic interrupt_decode(bit use_reset);
    int wait_cycles;
    wait_cycles = $urandom_range(1, ABANDON_CYCLES_MAX);
    while ((wait_cycles > 0 && !done_seen) || marks_busy) begin
      @(posedge clk);
      wait_cycles--;
    end
    if (done_seen) begin
      $display("decoder: window %0d finished before its interruption", window_index);
    end
    if (use_reset) begin
      reset_decoder();
    end else begin
      run <= 1'b0;
      @(posedge clk);
      decoding = 1'b0;
      @(negedge clk);
      quiet = 1'b1;
      idle_cycles(3);
      quiet = 1'b0;
      run <= 1'b1;
      @(posedge clk);
    end
    $display("decoder: window %0d interrupted by %s", window_index,
             use_reset ? "reset" : "run low");
  endtask

  // Drop run in one growth scan of the window, a few groups after the scan starts. The check for
  // quiet outputs runs from the second cycle after the drop until the next launch, because a
  // unit must abandon its work within one cycle of seeing run low.
  task automatic flush_in_scan();
    int target;
    int skip;
    int scans;
    bit scan_seen;
    bit hit;
    target    = $urandom_range(1, (expect_passes > 0) ? expect_passes : 1);
    skip      = $urandom_range(0, 3);
    scans     = 0;
    scan_seen = 1'b0;
    hit       = 1'b0;
    while (!done_seen) begin
      @(posedge clk);
      if (marks_busy) begin
        continue;
      end
      if (in_scan && !scan_seen) begin
        scans++;
      end
      scan_seen = in_scan;
      if (in_scan && scans >= target && scan_take) begin
        if (skip == 0) begin
          hit = 1'b1;
          break;
        end
        skip--;
      end
    end
    run <= 1'b0;
    @(posedge clk);
    decoding = 1'b0;
    @(negedge clk);
    quiet = 1'b1;
    idle_cycles($urandom_range(0, 2));
    run <= 1'b1;
    @(posedge clk);
    flushes++;
    scan_flushes += hit;
    $display("decoder: window %0d (%s) flushed %s growth scan %0d of %0d", window_index, kind,
             hit ? "in" : "after its end, aimed at", target, expect_passes);
  endtask

  // Edge cases of the control inputs. Each window is decoded once against the model, after a case
  // that drives run, open, reset or the loads at an edge. The window that a case abandons carries
  // other events than the one that is checked, so a layer, a root or a result that outlives the
  // flush changes the corrections.
  typedef enum int {
    EDGE_BACK_TO_BACK,
    EDGE_LOAD_RUN,
    EDGE_LAUNCH_RUN,
    EDGE_DECODE_RUN,
    EDGE_LOAD_RESET,
    EDGE_DECODE_RESET,
    EDGE_LOAD_OPEN,
    EDGE_LAUNCH_OPEN
  } edge_case_e;

  typedef enum int {
    FLUSH_RUN,
    FLUSH_RESET,
    FLUSH_OPEN
  } flush_e;

  localparam int unsigned EDGE_CASES = 8;
  localparam int unsigned EDGE_CASES_PLAIN = 6;

  // Mid-decode flush triggers
  localparam int TRIGGER_AFTER_LAUNCH = 0;
  localparam int TRIGGER_CORRECTION = 1;
  localparam int TRIGGER_FIRST_DONE = 2;
  localparam int TRIGGER_MARKS_END = 3;
  localparam int TRIGGER_RANDOM = 4;

  layer_load_t decoy                    [MAX_LAYERS];
  int          edge_hits                [EDGE_CASES];
  int          edge_seen                [string];
  int          edge_flushes = 0;
  bit          window_opened = 1'b0;
  bit          done_last_cycle = 1'b0;
  bit          registers_changed = 1'b0;
  int          late_changes = 0;

  function automatic string flush_name(flush_e how);
    case (how)
      FLUSH_RUN:   return "run";
      FLUSH_RESET: return "reset";
      default:     return "open";
    endcase
  endfunction

  // Draw the abandoned window: the shape and codes of the checked one, a quarter of the ancillas set.
  // Layer 0 of an open bottom has no nodes, and keeps no event as in the model's windows.
  task automatic make_decoy();
    logic [MAX_ANC-1:0] mask;
    mask = (MAX_ANC'(1) << ((d * d - 1) / 2)) - MAX_ANC'(1);
    for (int k = 0; k < layer_count; k++) begin
      decoy[k]        = layers[k];
      decoy[k].events = MAX_ANC'({$urandom, $urandom} & {$urandom, $urandom}) & mask;
    end
    if (bottom_open != 0) begin
      decoy[0].events = '0;
    end
  endtask

  task automatic open_window();
    open <= 1'b1;
    @(posedge clk);
    open <= 1'b0;
    window_opened = 1'b1;
  endtask

  task automatic start_flush(flush_e how);
    case (how)
      FLUSH_RUN: run <= 1'b0;
      FLUSH_RESET: begin
        rst_n <= 1'b0;
        run   <= 1'b0;
      end
      default: begin
        open       <= 1'b1;
        load_valid <= 1'b0;
      end
    endcase
  endtask

  // Take the flush and keep the outputs quiet, then raise run after low_cycles cycles, with open in
  // the same cycle when asked. Return where the next window's open or first load can be driven.
  task automatic end_flush(flush_e how, int low_cycles, bit open_with_run);
    @(posedge clk);
    launch     <= 1'b0;
    load_valid <= 1'b0;
    load       <= '0;
    open       <= 1'b0;
    window_opened = (how == FLUSH_OPEN);
    @(negedge clk);
    decoding    = 1'b0;
    quiet       = 1'b1;
    passes_held = 1'b0;
    edge_flushes++;
    if (how == FLUSH_OPEN) begin
      return;
    end
    if (how == FLUSH_RUN) begin
      repeat (low_cycles - 1) @(posedge clk);
    end else begin
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
      window_cycles = 0;
      @(posedge clk);
      while (!init_done) begin
        if (window_cycles > INIT_CYCLES_MAX) begin
          $display("FAIL: no o_init_done %0d cycles after reset", INIT_CYCLES_MAX);
          $fatal(1, "init");
        end
        @(posedge clk);
      end
    end

    // Raise run, and open with it or in the cycle after
    run <= 1'b1;
    if (open_with_run) begin
      open_window();
    end else begin
      @(posedge clk);
    end
  endtask

  // Load the checked window or the abandoned one, one layer a cycle when tight, and start a flush
  // at the cut: before layer cut_layer is offered (phase 0), as it is offered (1), in the cycle of
  // its transfer (2) or in the cycle after its transfer (3)
  task automatic load_layers(bit use_decoy, bit tight, int cut_layer, int cut_phase, flush_e how);
    for (int k = 0; k < layer_count; k++) begin
      while (!tight && $urandom_range(
          7
      ) == 0) begin
        load_valid <= 1'b0;
        @(posedge clk);
      end
      if (k == cut_layer && cut_phase == 0) begin
        load_valid <= 1'b0;
        start_flush(how);
        return;
      end
      load_valid <= 1'b1;
      load       <= use_decoy ? decoy[k] : layers[k];
      if (k == cut_layer && cut_phase == 1) begin
        start_flush(how);
        return;
      end

      // Flush in the transfer cycle, seen from the ready of the falling edge before it
      if (k == cut_layer && cut_phase == 2) begin
        @(negedge clk);
        while (!load_ready) begin
          @(posedge clk);
          @(negedge clk);
        end
        start_flush(how);
        return;
      end
      @(posedge clk);
      while (!load_ready) begin
        @(posedge clk);
      end
      if (k == cut_layer && cut_phase == 3) begin
        if (k + 1 < layer_count && how == FLUSH_RUN) begin
          load <= use_decoy ? decoy[k+1] : layers[k+1];
        end else begin
          load_valid <= 1'b0;
        end
        start_flush(how);
        return;
      end
    end
    load_valid <= 1'b0;
    load       <= '0;
  endtask

  // Drive a launch without waiting for it, for a launch in the cycle of a flush
  task automatic drive_launch();
    window_shape_t next_shape;
    next_shape.layers      = LAYER_W'(layer_count);
    next_shape.bottom_open = bottom_open[0];
    next_shape.top_open    = top_open[0];
    launch      <= 1'b1;
    shape       <= next_shape;
    correlate   <= (correlated != 0);
    corr_weight <= WEIGHT_W'(window_corr_weight);
  endtask

  // Wait for the trigger of a flush in mid-decode, or for the end of the window
  task automatic wait_trigger(int trigger);
    int wait_cycles;
    wait_cycles = (trigger == TRIGGER_AFTER_LAUNCH) ? $urandom_range(0, 3) :
        $urandom_range(1, ABANDON_CYCLES_MAX);
    forever begin
      if (done_seen || (rst_n && run && done)) break;
      if ((trigger == TRIGGER_AFTER_LAUNCH || trigger == TRIGGER_RANDOM) && wait_cycles <= 0) break;
      if (trigger == TRIGGER_CORRECTION && corr_valid) break;
      if (trigger == TRIGGER_FIRST_DONE && first_done) break;
      if (trigger == TRIGGER_MARKS_END && marks_end) break;
      @(posedge clk);
      wait_cycles--;
    end
    while (marks_busy) begin
      @(posedge clk);
    end
  endtask

  // Wait for o_done of the checked window, with o_busy high until then
  task automatic wait_done();
    forever begin
      @(posedge clk);
      if (decoding && cycle > launch_cycle && !done_seen && !done && !busy) begin
        errors++;
        $error("window %0d: o_busy low before done", window_index);
      end
      if (rst_n && run && done) break;
    end
    @(negedge clk);
    decoding = 1'b0;
  endtask

  task automatic edge_window(int index, output int load_cycles);
    edge_case_e which;
    flush_e     how;
    int         count;
    int         hit;
    int         phase;
    int         cut_layer;
    int         trigger;
    int         low_cycles;
    bit         open_with_run;
    string      label;
    string      ending;
    int         start;

    count = (open_flush != 0) ? EDGE_CASES : EDGE_CASES_PLAIN;
    which = edge_case_e'(index % count);
    hit   = edge_hits[which]++;
    case (which)
      EDGE_LOAD_RESET, EDGE_DECODE_RESET: how = FLUSH_RESET;
      EDGE_LOAD_OPEN, EDGE_LAUNCH_OPEN:   how = FLUSH_OPEN;
      default:                            how = FLUSH_RUN;
    endcase
    low_cycles    = 1 + hit % 3;
    open_with_run = (hit % 2 == 0);
    case (which)
      EDGE_BACK_TO_BACK: begin
        label = (done_last_cycle && !registers_changed) ? "back_to_back" : "after_idle";
      end

      // Flush around one load, most often the first
      EDGE_LOAD_RUN, EDGE_LOAD_RESET, EDGE_LOAD_OPEN: begin
        phase     = (how == FLUSH_OPEN) ? 3 * (hit % 2) : hit % 4;
        cut_layer = (hit % 3 == 2) ? $urandom_range(layer_count - 1) : 0;
        make_decoy();
        open_window();
        load_layers(1'b1, hit % 2 == 0, cut_layer, phase, how);
        end_flush(how, low_cycles, open_with_run);
        label = $sformatf("load_%s_layer_%0d_phase_%0d", flush_name(how), cut_layer, phase);
      end

      // Flush after the last load: with no launch, with the launch, or one to three cycles after it
      EDGE_LAUNCH_RUN, EDGE_LAUNCH_OPEN: begin
        phase = hit % 5;
        // Open only before the launch, because the decoder asserts that no window opens while busy
        if (how == FLUSH_OPEN) phase = 0;
        make_decoy();
        open_window();
        load_layers(1'b1, 1'b1, -1, 0, how);
        if (phase == 0) begin
          start_flush(how);
        end else if (phase == 1) begin
          drive_launch();
          start_flush(how);
        end else begin
          launch_gap = 0;
          start_decode();
          launch_gap = -1;
          repeat (phase - 2) @(posedge clk);
          while (marks_busy) @(posedge clk);
          start_flush(how);
        end
        end_flush(how, low_cycles, open_with_run);
        label = $sformatf("launch_%s_phase_%0d", flush_name(how), phase);
      end

      // Flush in mid-decode
      default: begin
        if (correlated != 0) begin
          trigger = hit % 5;
        end else begin
          trigger = (hit % 3 == 2) ? TRIGGER_RANDOM : hit % 3;
        end
        make_decoy();
        open_window();
        load_layers(1'b1, 1'b0, -1, 0, how);
        start_decode();
        wait_trigger(trigger);
        ending = done_seen ? "_done" : "";
        label  = $sformatf("decode_%s_trigger_%0d%s", flush_name(how), trigger, ending);
        start_flush(how);
        end_flush(how, low_cycles, open_with_run);
      end
    endcase

    // Load the checked window with no gap and launch it in the cycle after its last load. New
    // weights arrive with the open, or in the cycle before the first load after a flush by open,
    // which is as late as the weight table's ready lets them come.
    $display("decoder: window %0d (%s), %s", window_index, kind, label);
    start = cycle;
    if (weights != window_weights) begin
      weights <= window_weights;
      late_changes++;
      if (window_opened) begin
        @(posedge clk);
      end
    end
    if (!window_opened) begin
      open_window();
    end
    load_layers(1'b0, 1'b1, -1, 0, FLUSH_RUN);
    load_cycles = cycle - start;
    launch_gap  = 0;
    start_decode();
    launch_gap = -1;
    wait_done();
    done_last_cycle = 1'b1;
    window_opened   = 1'b0;
    if (!edge_seen.exists(label)) edge_seen[label] = 0;
    edge_seen[label]++;
  endtask

  // Report the cases hit, and fail a run that missed one
  task automatic report_edges();
    int count;
    count = (open_flush != 0) ? EDGE_CASES : EDGE_CASES_PLAIN;
    foreach (edge_seen[name]) begin
      $display("decoder: edge case %-32s %3d windows", name, edge_seen[name]);
    end
    $display("decoder: %0d flushes before the checked windows, %0d weight changes next to a load",
             edge_flushes, late_changes);
    if (late_weights != 0 && late_changes == 0) begin
      errors++;
      $error("no weight change came next to a load");
    end
    for (int k = 0; k < count; k++) begin
      if (edge_hits[k] == 0) begin
        errors++;
        $error("edge case %0d never ran", k);
      end
    end
    if (!edge_seen.exists("back_to_back")) begin
      errors++;
      $error("no window was opened in the cycle after the last one's o_done");
    end
  endtask

  function automatic string describe(logic [CORR_W-1:0] value);
    correction_t entry;
    entry = value;
    return $sformatf("(%0d, %0d, %0d)", entry.kind, entry.layer, entry.index);
  endfunction

  // Compare pass 1 of a correlated window: its status, pass count and corrections
  task automatic check_first();
    logic [CORR_W-1:0] got [$];
    logic [CORR_W-1:0] want[$];
    if (!first_seen) begin
      errors++;
      $error("window %0d (%s, d %0d): no o_first_done", window_index, kind, d);
      return;
    end
    if (first_status_seen !== decode_status_e'(first_status)) begin
      errors++;
      $error("window %0d (%s, d %0d): pass-1 status %0d, expected %0d", window_index, kind, d,
             first_status_seen, first_status);
    end
    if (first_passes_seen !== PASSES_W'(first_passes)) begin
      errors++;
      $error("window %0d (%s, d %0d): %0d pass-1 growth passes, expected %0d", window_index, kind,
             d, first_passes_seen, first_passes);
    end
    if (first_status != DECODE_OK) begin
      return;
    end
    got  = seen_first;
    want = expected_marked;
    got.sort();
    want.sort();
    if (got != want) begin
      errors++;
      $error("window %0d (%s, d %0d): pass-1 corrections differ, %0d seen, %0d expected",
             window_index, kind, d, got.size(), want.size());
      foreach (got[k]) $display("  seen %s", describe(got[k]));
      foreach (want[k]) $display("  want %s", describe(want[k]));
    end
  endtask

  // Compare the correction sets of one window
  task automatic check_window();
    logic [CORR_W-1:0] got        [$];
    logic [CORR_W-1:0] want       [$];
    int                mismatches;
    if (correlated != 0 && mark_port != 0
        && (done_marks.applied !== mark_applied[0] || done_marks.overflow !== mark_overflow[0])) begin
      errors++;
      $error("window %0d (%s, d %0d): mark status applied %b overflow %b, expected %0d %0d",
             window_index, kind, d, done_marks.applied, done_marks.overflow, mark_applied,
             mark_overflow);
    end
    if (correlated != 0) begin
      check_first();
      correlated_windows++;
      mark_cycles_sum += mark_cycles;
      first_cycles_sum += first_cycle - launch_cycle;
      second_cycles_sum += done_cycle - first_cycle - mark_cycles;
    end
    got  = seen;
    want = expected;
    got.sort();
    want.sort();
    if (done_status !== decode_status_e'(expect_status)) begin
      errors++;
      $error("window %0d (%s, d %0d): status %0d, expected %0d", window_index, kind, d,
             done_status, expect_status);
    end
    if (done_passes !== PASSES_W'(expect_passes)) begin
      errors++;
      $error("window %0d (%s, d %0d): %0d growth passes, expected %0d", window_index, kind, d,
             done_passes, expect_passes);
    end
    passes_held = 1'b1;

    // A capped window does not commit, so only its status is compared
    if (expect_status != DECODE_OK) begin
      return;
    end
    mismatches = 0;
    for (int k = 0, j = 0; k < got.size() || j < want.size();) begin
      if (j >= want.size() || (k < got.size() && got[k] < want[j])) begin
        if (mismatches < 8) begin
          $error("window %0d (%s, d %0d): extra correction %s", window_index, kind, d, describe(
                 got[k]));
        end
        mismatches++;
        k++;
      end else if (k >= got.size() || want[j] < got[k]) begin
        if (mismatches < 8) begin
          $error("window %0d (%s, d %0d): missing correction %s", window_index, kind, d, describe(
                 want[j]));
        end
        mismatches++;
        j++;
      end else begin
        k++;
        j++;
      end
    end
    if (mismatches > 0) begin
      errors++;
      $error("window %0d (%s, d %0d): %0d corrections differ, %0d seen, %0d expected",
             window_index, kind, d, mismatches, got.size(), want.size());
    end
  endtask

  task automatic record_timing(int load_cycles, int handle);
    int decode_cycles;
    decode_cycles = done_cycle - launch_cycle;
    if (!kind_windows.exists(kind)) begin
      kind_windows[kind]    = 0;
      kind_decode_sum[kind] = 0;
      kind_decode_max[kind] = 0;
      kind_load_sum[kind]   = 0;
      kind_first_sum[kind]  = 0;
    end
    kind_windows[kind]++;
    kind_decode_sum[kind] += decode_cycles;
    kind_load_sum[kind] += load_cycles;
    kind_first_sum[kind] += (first_corr_cycle < 0) ? decode_cycles : first_corr_cycle - launch_cycle;
    if (decode_cycles > kind_decode_max[kind]) begin
      kind_decode_max[kind] = decode_cycles;
    end
    kind_decode_all[kind].push_back(decode_cycles);
    u_grow_rate.add_passes(int'(done_passes));
    if (handle != 0) begin
      $fdisplay(handle, "%0d,%s,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d", window_index, kind, d,
                defects, growth_rounds, expect_passes, tree_edges, seen.size(), load_cycles,
                (first_corr_cycle < 0) ? -1 : first_corr_cycle - launch_cycle, decode_cycles);
    end
  endtask

  // Report cycles by window kind and check the budgets
  task automatic report_timing();
    bit growth_ok;
`ifndef AMB_RAM_MACROS
    u_front_check.report("decoder");
`endif
    u_grow_rate.report("decoder", `DEC_TYPE == 0 ? "x" : "z", growth_ok);
    if (!growth_ok) begin
      errors++;
      $error("growth figures could not be measured");
    end
    foreach (kind_windows[name]) begin
      int    sorted_cycles[$];
      int    p99;
      real   mean;
      string line;
      sorted_cycles = kind_decode_all[name];
      sorted_cycles.sort();
      p99 = sorted_cycles[(sorted_cycles.size()*99)/100];
      mean = real'(kind_decode_sum[name]) / kind_windows[name];
      line = $sformatf(
          "decoder: %-12s %5d windows, launch to done mean %7.1f p99 %5d max %5d",
          name,
          kind_windows[name],
          mean,
          p99,
          kind_decode_max[name]
      );
      line = {
        line,
        $sformatf(
            ", first correction mean %7.1f, load mean %5.1f cycles",
            real'(kind_first_sum[name]) / kind_windows[name],
            real'(kind_load_sum[name]) / kind_windows[name]
        )
      };
      $display("%s", line);
      line = $sformatf(
          "FIGURE decode_%s type=%s mean=%0.1f p99=%0d max=%0d windows=%0d",
          name,
          `DEC_TYPE == 0 ? "x" : "z",
          mean,
          sorted_cycles[(sorted_cycles.size()*99+99)/100-1],
          sorted_cycles[$],
          sorted_cycles.size()
      );
      if (mean_budget > 0) line = {line, $sformatf(" target_mean=%0d", mean_budget)};
      if (max_budget > 0) line = {line, $sformatf(" target_max=%0d", max_budget)};
      $display("%s", line);
      if (mean_budget > 0 && mean > mean_budget) begin
        errors++;
        $error("%s: mean decode %0.1f cycles over the budget of %0d", name, mean, mean_budget);
      end
      if (max_budget > 0 && kind_decode_max[name] > max_budget) begin
        errors++;
        $error("%s: decode of %0d cycles over the budget of %0d", name, kind_decode_max[name],
               max_budget);
      end
    end
  endtask

  // Report the peel cycles of each pass
  task automatic report_peel();
    for (int pass = 0; pass < 2; pass++) begin
      int     sorted[$];
      longint sum;
      if (peel_cycles[pass].size() == 0) continue;
      sorted = peel_cycles[pass];
      sorted.sort();
      sum = 0;
      foreach (sorted[k]) sum += sorted[k];
      $display("FIGURE peel type=%s pass=%0d mean=%0.1f p99=%0d max=%0d peels=%0d",
               `DEC_TYPE == 0 ? "x" : "z", pass + 1, real'(sum) / sorted.size(),
               sorted[(sorted.size()*99+99)/100-1], sorted[$], sorted.size());
    end
  endtask

  initial begin
    int handle;
    int cycles_handle;
    int window_total;
    int load_cycles;
    int decoded;
    int interrupted;

    if (!$value$plusargs("vectors=%s", vectors)) vectors = "decoder_vectors.txt";
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("abandon_every=%d", abandon_every)) abandon_every = 0;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("mean_budget=%d", mean_budget)) mean_budget = 0;
    if (!$value$plusargs("max_budget=%d", max_budget)) max_budget = 0;
    if (!$value$plusargs("min_scan_flushes=%d", min_scan_flushes)) min_scan_flushes = 0;
    if (!$value$plusargs("correlate=%d", correlated)) correlated = 0;
    if (!$value$plusargs("mark_port=%d", mark_port)) mark_port = 0;
    if (!$value$plusargs("edges=%d", edges)) edges = 0;
    if (!$value$plusargs("open_flush=%d", open_flush)) open_flush = 0;
    if (!$value$plusargs("late_weights=%d", late_weights)) late_weights = 0;

    // Decode as a first pass with correlation on, whose corrections name the marked qubits
    if ($test$plusargs("mark_qubits")) begin
      force u_dut.mark_qubits = 1'b1;
      $display("decoder: corrections name the qubits that they mark");
    end
    cycles_handle = 0;
    if ($value$plusargs("cycles_file=%s", cycles_file)) begin
      cycles_handle = $fopen(cycles_file, "w");
      $fdisplay(
          cycles_handle,
          "window,kind,d,defects,growth_rounds,passes,tree_edges,corrections,load,first,decode");
    end

    handle = $fopen(vectors, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", vectors);
      $fatal(1, "no vectors");
    end
    void'($fscanf(handle, "%d", window_total));
    $display("decoder: type %0d, %0d lanes, %0d windows from %s, ready %0d%%", `DEC_TYPE,
             `DEC_LANES, window_total, vectors, ready_percent);

    distance           = DIST_W'(MAX_DISTANCE);
    cluster_cap        = CAP_W'(NODE_COUNT);
    run                = 1'b0;
    open               = 1'b0;
    load_valid         = 1'b0;
    load               = '0;
    launch             = 1'b0;
    shape              = '0;
    corr_ready         = 1'b0;
    weights            = '0;
    passes_held        = 1'b0;
    correlate          = 1'b0;
    corr_weight        = '0;
    marks_end          = 1'b0;
    mark_valid         = 1'b0;
    mark               = '0;
    window_corr_weight = 0;
    reset_decoder();
    $display("decoder: clear pass done after reset");

    decoded     = 0;
    interrupted = 0;
    for (int w = 0; w < window_total; w++) begin
      read_window(handle);

      // Change the registers and weights only while the decoder is idle
      // With late_weights, the edge cases change the weights themselves
      registers_changed = 1'b0;
      if (distance != DIST_W'(d) || cluster_cap != CAP_W'(cap)
          || (weights != window_weights && (late_weights == 0 || edges == 0))) begin
        registers_changed = 1'b1;
        idle_cycles(2);
        distance    <= DIST_W'(d);
        cluster_cap <= CAP_W'(cap);
        weights     <= window_weights;
        idle_cycles(2);
      end
      window_cycles = 0;

      // Drive the control inputs at an edge before the window, then decode it
      if (edges != 0) begin
        edge_window(w, load_cycles);
        check_window();
        record_timing(load_cycles, cycles_handle);
        decoded++;
        if (decoded % 10 == 0 || decoded == window_total) begin
          $display("decoder: %0d of %0d windows decoded, %0d errors", decoded, window_total,
                   errors);
        end
        continue;
      end

      // Interrupt some windows, then decode them again
      if ((abandon_every > 0 && w % abandon_every == abandon_every - 1)
          || (reset_every > 0 && w % reset_every == reset_every - 1)) begin
        load_window(load_cycles);
        start_decode();
        interrupt_decode(reset_every > 0 && w % reset_every == reset_every - 1);
        interrupted++;
        window_cycles = 0;
      end

      // Abandon a flush window in a growth scan, and check only the window after it
      if (kind.substr(0, 4) == "flush") begin
        load_window(load_cycles);
        start_decode();
        flush_in_scan();
        continue;
      end

      load_window(load_cycles);
      start_decode();
      while (!done_seen) begin
        @(posedge clk);
        if (decoding && cycle > launch_cycle && !done_seen && !done && !busy) begin
          errors++;
          $error("window %0d: o_busy low before done", window_index);
        end
      end
      decoding = 1'b0;
      check_window();
      record_timing(load_cycles, cycles_handle);
      decoded++;
      if (decoded % 50 == 0 || decoded == window_total) begin
        $display("decoder: %0d of %0d windows decoded, %0d errors", decoded, window_total, errors);
      end
    end
    $fclose(handle);
    if (cycles_handle != 0) begin
      $fclose(cycles_handle);
    end

    idle_cycles(4);
    report_timing();
    report_peel();
    if (correlated != 0 && correlated_windows > 0) begin
      $display(
          "decoder: %0d correlated windows, mean cycles: pass 1 %0.1f, marks %0.1f, pass 2 %0.1f",
          correlated_windows, real'(first_cycles_sum) / correlated_windows,
          real'(mark_cycles_sum) / correlated_windows,
          real'(second_cycles_sum) / correlated_windows);
      $display("FIGURE decode_passes type=%s pass1=%0.1f marks=%0.1f pass2=%0.1f windows=%0d",
               `DEC_TYPE == 0 ? "x" : "z", real'(first_cycles_sum) / correlated_windows,
               real'(mark_cycles_sum) / correlated_windows,
               real'(second_cycles_sum) / correlated_windows, correlated_windows);
      $display("decoder: %0d pass-2 node store reads checked for stale pass-1 entries",
               stale_checks);
      if (stale_checks == 0) begin
        errors++;
        $error("no pass-2 node store read was checked");
      end
`ifndef AMB_RAM_MACROS
      if (poison_stale != 0) begin
        poisoned_words = poisoned_bank[0] + poisoned_bank[1] + poisoned_bank[2] + poisoned_bank[3];
        $display(
            "decoder: %0d root-table words of pass 1 poisoned at the start of %0d second passes",
            poisoned_words, poisoned_windows);
        if (poisoned_words == 0) begin
          errors++;
          $error("no root-table word of pass 1 was left to poison");
        end
      end
`endif
    end
    if (edges != 0) begin
      report_edges();
    end
    if (flushes > 0) begin
      $display("decoder: %0d windows flushed, %0d of them in a growth scan", flushes, scan_flushes);
    end
    if (scan_flushes < min_scan_flushes) begin
      errors++;
      $error("%0d flushes in a growth scan, at least %0d needed", scan_flushes, min_scan_flushes);
    end
    if (errors == 0 && decoded + flushes == window_total && decoded > 0) begin
      $display("PASS: %0d windows, %0d interrupted and decoded again, %0d flushed", decoded,
               interrupted, flushes);
    end else begin
      $display("FAIL: %0d errors in %0d windows", errors, decoded);
    end
    $finish;
  end

endmodule
