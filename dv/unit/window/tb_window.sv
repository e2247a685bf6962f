// Window manager unit testbench

module tb_window;
  import amb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SETTLE_CYCLES = 40;
  localparam int unsigned TYPES = 2;
  localparam int unsigned VALUE_W = 256;
  localparam int unsigned LANES = 4;
  localparam int unsigned MAX_EXPERIMENTS = 256;
  localparam int unsigned DRAIN_MARGIN = 16;
  localparam int unsigned MARKS_END_LATENCY = 3;
  localparam int unsigned LAUNCH_ALLOWANCE = 3;

  localparam int END_FINAL = 0;
  localparam int END_BUDGET = 1;
  localparam int END_CAPPED = 2;
  localparam int END_ABANDON = 3;
  localparam int END_RESET = 4;
  localparam int END_CUT = 5;
  localparam int END_BUDGET_LOAD = 6;

  // Vectors of one window
  class window_vec;
    int first;
    bit final_flag;
    int final_round;
    int final_basis;
    int final_raw;
    int commit;
    int outcome;
    int generation;
    int hold;
    window_shape_t shape[TYPES];
    int delay[TYPES];
    decode_status_e status[TYPES];
    int first_delay[TYPES];
    int second_start[TYPES];
    decode_status_e first_status[TYPES];
    bit first_pulse[TYPES];
    mark_status_t marks[TYPES];
    int corr_weight[TYPES];
    correction_t first_x[$];
    correction_t first_z[$];
    layer_load_t loads_x[$];
    layer_load_t loads_z[$];
    correction_t corrections_x[$];
    correction_t corrections_z[$];
    trace_t trace_x[$];
    trace_t trace_z[$];
  endclass

  // Vectors of one experiment
  class experiment_vec;
    int distance;
    int init_basis;
    int budget;
    int end_kind;
    int end_window;
    int abandon_after;
    int restart_after;
    bit correlate;
    queue_rec_t records[$];
    int arrival[$];
    window_vec windows[$];
  endclass

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              run = 1'b0;
  logic                              start = 1'b0;
  logic           [      DIST_W-1:0] distance = DIST_W'(3);
  basis_e                            init_basis = BASIS_Z;
  logic           [     CYCLE_W-1:0] budget = '0;
  logic                              table_ready;
  logic                              table_ready_r = 1'b0;
  logic           [       GEN_W-1:0] table_generation = '0;
  logic                              correlate = 1'b0;
  logic                              window_correlate;

  logic                              rd_valid;
  logic           [QUEUE_ADDR_W-1:0] rd_offset;
  logic                              rd_return_valid = 1'b0;
  queue_rec_t                        rd_return;
  logic                              release_pulse;
  logic           [     LAYER_W-1:0] release_count;
  logic           [     DEPTH_W-1:0] depth = '0;
  logic                              newest_final = 1'b0;
  logic                              open_pulse;
  logic           [       TYPES-1:0] load_valid;
  logic           [       TYPES-1:0] load_ready;
  layer_load_t                       load                   [TYPES];
  logic                              launch;
  window_shape_t                     shape                  [TYPES];
  logic           [       TYPES-1:0] corr_valid;
  logic           [       TYPES-1:0] corr_ready;
  correction_t                       corr                   [TYPES];
  logic           [       TYPES-1:0] done;
  decode_status_e                    status                 [TYPES];
  logic           [       TYPES-1:0] corr_first;
  logic           [       TYPES-1:0] first_done;
  mark_status_t                      mark_status            [TYPES];
  logic           [       TYPES-1:0] mark_valid;
  mark_t                             mark                   [TYPES];
  logic           [       TYPES-1:0] marks_end;
  logic           [       TYPES-1:0] mark_overflow;
  logic           [       TYPES-1:0] trace_valid;
  trace_t                            trace                  [TYPES];
  logic                              final_valid;
  logic           [     ROUND_W-1:0] final_round;
  basis_e                            final_basis;
  logic                              final_raw;
  logic                              window_launch;
  logic                              window_commit;
  logic           [     ROUND_W-1:0] commit_round;
  logic                              commit_any;
  logic                              window_done;
  logic                              lost_budget;
  logic                              lost_capped;

  experiment_vec                     experiments            [    $];
  experiment_vec                     exp;
  int                                errors = 0;
  int                                checks = 0;
  int                                cycles = 0;
  int                                exp_cycle = 0;
  int                                run_low_cycles = 0;

  // Progress of the current experiment, cleared by the start pulse
  int                                launches = 0;
  int                                launch_cycle = 0;
  int                                ready_cycle = -1;
  int                                released_rounds = 0;
  int                                launch_delay_max = 0;
  int                                launches_timed = 0;
  int                                decoder_launches = 0;
  int                                losses_in_load = 0;
  int                                commit_cycle = 0;
  int                                commits = 0;
  int                                releases = 0;
  int                                markers                [TYPES];
  int                                finals = 0;
  bit                                final_seen = 1'b0;
  bit                                lost_seen = 1'b0;
  int                                loaded_layers = 0;
  int                                total_corrections = 0;
  int                                total_windows = 0;
  int                                trace_entries = 0;
  int                                exp_index = 0;
  int                                cuts = 0;
  int                                cuts_in_trace = 0;
  int                                table_window = 0;
  int                                table_hold = 0;
  int                                table_waits = 0;
  int                                table_holds = 0;
  bit                                copy_at_commit = 1'b0;

  initial begin
    for (int t = 0; t < TYPES; t++) begin
      markers[t] = 0;
    end
  end

  amb_window u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_run             (run),
      .i_start           (start),
      .i_distance        (distance),
      .i_init_basis      (init_basis),
      .i_window_budget   (budget),
      .i_table_ready     (table_ready),
      .i_table_generation(table_generation),
      .i_correlate       (correlate),
      .o_rd_valid        (rd_valid),
      .o_rd_offset       (rd_offset),
      .i_rd_valid        (rd_return_valid),
      .i_rd_rec          (rd_return),
      .o_release         (release_pulse),
      .o_release_count   (release_count),
      .i_depth           (depth),
      .i_newest_final    (newest_final),
      .o_open            (open_pulse),
      .o_load_valid_x    (load_valid[TYPE_X]),
      .o_load_valid_z    (load_valid[TYPE_Z]),
      .i_load_ready_x    (load_ready[TYPE_X]),
      .i_load_ready_z    (load_ready[TYPE_Z]),
      .o_load_x          (load[TYPE_X]),
      .o_load_z          (load[TYPE_Z]),
      .o_launch          (launch),
      .o_shape_x         (shape[TYPE_X]),
      .o_shape_z         (shape[TYPE_Z]),
      .o_correlate       (window_correlate),
      .i_corr_valid_x    (corr_valid[TYPE_X]),
      .o_corr_ready_x    (corr_ready[TYPE_X]),
      .i_corr_x          (corr[TYPE_X]),
      .i_corr_valid_z    (corr_valid[TYPE_Z]),
      .o_corr_ready_z    (corr_ready[TYPE_Z]),
      .i_corr_z          (corr[TYPE_Z]),
      .i_corr_first_x    (corr_first[TYPE_X]),
      .i_corr_first_z    (corr_first[TYPE_Z]),
      .i_first_done_x    (first_done[TYPE_X]),
      .i_first_done_z    (first_done[TYPE_Z]),
      .i_done_x          (done[TYPE_X]),
      .i_done_z          (done[TYPE_Z]),
      .i_status_x        (status[TYPE_X]),
      .i_status_z        (status[TYPE_Z]),
      .i_mark_status_x   (mark_status[TYPE_X]),
      .i_mark_status_z   (mark_status[TYPE_Z]),
      .o_mark_valid_x    (mark_valid[TYPE_X]),
      .o_mark_x          (mark[TYPE_X]),
      .o_marks_end_x     (marks_end[TYPE_X]),
      .o_mark_valid_z    (mark_valid[TYPE_Z]),
      .o_mark_z          (mark[TYPE_Z]),
      .o_marks_end_z     (marks_end[TYPE_Z]),
      .o_trace_x_valid   (trace_valid[TYPE_X]),
      .o_trace_x         (trace[TYPE_X]),
      .o_trace_z_valid   (trace_valid[TYPE_Z]),
      .o_trace_z         (trace[TYPE_Z]),
      .o_final_valid     (final_valid),
      .o_final_round     (final_round),
      .o_final_basis     (final_basis),
      .o_final_raw       (final_raw),
      .o_window_launch   (window_launch),
      .o_window_commit   (window_commit),
      .o_mark_overflow_x (mark_overflow[TYPE_X]),
      .o_mark_overflow_z (mark_overflow[TYPE_Z]),
      .o_commit_round    (commit_round),
      .o_commit_any      (commit_any),
      .o_done            (window_done),
      .o_lost_budget     (lost_budget),
      .o_lost_capped     (lost_capped)
  );

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void expect_equal(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
    end
  endfunction

  function automatic window_vec current_window(int index);
    if (index >= exp.windows.size()) begin
      fail($sformatf("window %0d beyond the %0d expected", index, exp.windows.size()));
      return null;
    end
    return exp.windows[index];
  endfunction

  // Read the vector file
  task automatic read_vectors(string path);
    int                  handle;
    int                  count;
    int                  records;
    int                  windows;
    int                  value;
    int                  layers;
    int                  corrections;
    int                  entries;
    int                  arrival;
    string               keyword;
    logic  [VALUE_W-1:0] field       [6];
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1, "no vectors");
    end
    void'($fscanf(handle, "%s %d", keyword, count));
    for (int e = 0; e < count; e++) begin
      experiment_vec x;
      x = new();
      void'($fscanf(
          handle,
          "%s %d %d %d %d %d %d %d %d",
          keyword,
          x.distance,
          x.init_basis,
          x.budget,
          x.end_kind,
          x.end_window,
          x.abandon_after,
          x.restart_after,
          value
      ));
      x.correlate = value[0];
      void'($fscanf(handle, "%s %d", keyword, records));
      for (int r = 0; r < records; r++) begin
        queue_rec_t record;
        int         rec_status;
        int         rec_basis;
        int         rec_raw;
        void'($fscanf(
            handle,
            "%s %d %d %d %d %h %h %h %h %h %h",
            keyword,
            rec_status,
            rec_basis,
            rec_raw,
            arrival,
            field[0],
            field[1],
            field[2],
            field[3],
            field[4],
            field[5]
        ));
        record.status      = round_status_e'(rec_status);
        record.basis       = basis_e'(rec_basis);
        record.raw_parity  = rec_raw[0];
        record.events_x    = field[0][MAX_ANC-1:0];
        record.events_z    = field[1][MAX_ANC-1:0];
        record.time_code_x = field[2][MAX_ANC*CODE_W-1:0];
        record.time_code_z = field[3][MAX_ANC*CODE_W-1:0];
        record.data_leak   = field[4][MAX_DATA-1:0];
        record.data_erase  = field[5][MAX_DATA-1:0];
        x.records.push_back(record);
        x.arrival.push_back(arrival);
      end
      void'($fscanf(handle, "%s %d", keyword, windows));
      for (int k = 0; k < windows; k++) begin
        window_vec w;
        w = new();
        void'($fscanf(
            handle,
            "%s %d %d %d %d %d %d %d %d %d",
            keyword,
            w.first,
            value,
            w.final_round,
            w.final_basis,
            w.final_raw,
            w.commit,
            w.outcome,
            w.generation,
            w.hold
        ));
        w.final_flag = value[0];
        for (int t = 0; t < TYPES; t++) begin
          int shape_layers;
          int bottom;
          int top;
          int shape_status;
          void'($fscanf(
              handle,
              "%s %d %d %d %d %d %d %d %d",
              keyword,
              shape_layers,
              bottom,
              top,
              w.delay[t],
              shape_status,
              layers,
              corrections,
              entries
          ));
          w.shape[t].layers      = LAYER_W'(shape_layers);
          w.shape[t].bottom_open = bottom[0];
          w.shape[t].top_open    = top[0];
          w.status[t]            = decode_status_e'(shape_status);
          for (int l = 0; l < layers; l++) begin
            layer_load_t layer;
            void'($fscanf(handle, "%s %d %h %h %h", keyword, value, field[0], field[1], field[2]));
            layer.layer      = LAYER_W'(value);
            layer.events     = field[0][MAX_ANC-1:0];
            layer.time_code  = field[1][MAX_ANC*CODE_W-1:0];
            layer.space_code = field[2][MAX_DATA*CODE_W-1:0];
            if (t == TYPE_X) w.loads_x.push_back(layer);
            else w.loads_z.push_back(layer);
          end
          for (int c = 0; c < corrections; c++) begin
            correction_t item;
            int          kind;
            int          layer;
            int          index;
            void'($fscanf(handle, "%s %d %d %d", keyword, kind, layer, index));
            item.kind  = corr_kind_e'(kind);
            item.layer = LAYER_W'(layer);
            item.index = DATA_W'(index);
            if (t == TYPE_X) w.corrections_x.push_back(item);
            else w.corrections_z.push_back(item);
          end
          for (int n = 0; n < entries; n++) begin
            trace_t          item;
            int              kind;
            longint unsigned round;
            int              index;
            void'($fscanf(handle, "%s %d %d %d", keyword, kind, round, index));
            item.kind       = corr_kind_e'(kind);
            item.round      = ROUND_W'(round);
            item.index      = DATA_W'(index);
            item.marks      = '0;
            item.generation = '0;
            if (t == TYPE_X) w.trace_x.push_back(item);
            else w.trace_z.push_back(item);
          end
          w.first_delay[t]  = 0;
          w.second_start[t] = 0;
          w.first_status[t] = DECODE_OK;
          w.first_pulse[t]  = 1'b1;
          w.marks[t]        = '0;
          w.corr_weight[t]  = 1;
          if (x.correlate) begin
            int first_status;
            int pulse;
            int overflow;
            int applied;
            void'($fscanf(
                handle,
                "%s %d %d %d %d %d %d %d %d",
                keyword,
                w.first_delay[t],
                w.second_start[t],
                first_status,
                pulse,
                overflow,
                applied,
                w.corr_weight[t],
                corrections
            ));
            w.first_status[t]   = decode_status_e'(first_status);
            w.first_pulse[t]    = pulse[0];
            w.marks[t].overflow = overflow[0];
            w.marks[t].applied  = applied[0];
            for (int c = 0; c < corrections; c++) begin
              correction_t item;
              int          kind;
              int          layer;
              int          index;
              void'($fscanf(handle, "%s %d %d %d", keyword, kind, layer, index));
              item.kind  = corr_kind_e'(kind);
              item.layer = LAYER_W'(layer);
              item.index = DATA_W'(index);
              if (t == TYPE_X) w.first_x.push_back(item);
              else w.first_z.push_back(item);
            end
          end
        end
        x.windows.push_back(w);
      end
      experiments.push_back(x);
    end
    $fclose(handle);
  endtask

  // Weight table stand-in. Ready falls in the cycle of a start or of a copy at a commit, and
  // stays low for the window's planned hold. A copy changes the generation at the end of its cycle.
  assign table_ready = table_ready_r && !start && !(window_commit && copy_at_commit);

  function automatic bit copy_before(int index);
    return index < exp.windows.size()
        && exp.windows[index].generation != exp.windows[index-1].generation;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      table_ready_r <= 1'b0;
      table_hold     = 0;
      copy_at_commit = 1'b0;
    end else if (start) begin
      table_window = 0;
      table_generation <= GEN_W'(exp.windows[0].generation);
      table_hold = exp.windows[0].hold;
      table_ready_r <= (table_hold == 0);
      copy_at_commit = copy_before(1);
      if (table_hold != 0) table_holds++;
    end else if (window_commit && run) begin
      table_window++;
      if (table_window < exp.windows.size()) begin
        if (copy_at_commit) begin
          table_generation <= GEN_W'(exp.windows[table_window].generation);
        end
        table_hold = exp.windows[table_window].hold;
        table_ready_r <= (table_hold == 0);
        copy_at_commit = copy_before(table_window + 1);
        if (table_hold != 0) table_holds++;
      end
    end else if (table_hold > 0) begin
      table_hold--;
      table_ready_r <= (table_hold == 0);
    end else if (!table_ready_r) begin
      table_ready_r <= 1'b1;
    end
  end

  // No layer is offered while the table is not ready
  always @(posedge clk) begin
    if (rst_n && run && !table_ready) begin
      checks++;
      if (load_valid != '0) begin
        fail($sformatf("layer offered while the weight table is not ready, window %0d", table_window
             ));
      end
      if (depth != '0) table_waits++;
    end
  end

  // Syndrome queue: arrivals, 2-cycle reads by offset, releases
  queue_rec_t held                    [$];
  int         next_record = 0;
  logic       read_stage_valid = 1'b0;
  queue_rec_t read_stage;

  always @(posedge clk) begin
    if (start) begin
      releases = 0;
    end
    if (!rst_n || !run) begin
      held.delete();
      next_record = 0;
      read_stage_valid <= 1'b0;
      rd_return_valid  <= 1'b0;
      depth            <= '0;
      newest_final     <= 1'b0;
    end else begin
      if (release_pulse) begin
        window_vec w;
        w = current_window(releases);
        if (w != null) begin
          expect_equal($sformatf("release count of window %0d", releases), release_count, w.commit);
        end
        if (release_count > held.size()) begin
          fail($sformatf("release of %0d rounds with %0d held", release_count, held.size()));
        end
        repeat (release_count) void'(held.pop_front());
        releases++;
      end

      read_stage_valid <= rd_valid;
      rd_return_valid  <= read_stage_valid;
      rd_return        <= read_stage;
      if (rd_valid) begin
        if (rd_offset >= held.size()) begin
          fail($sformatf("read of offset %0d with %0d held", rd_offset, held.size()));
          read_stage <= 'x;
        end else begin
          read_stage <= held[rd_offset];
        end
      end

      if (next_record < exp.records.size() && exp_cycle >= exp.arrival[next_record]) begin
        held.push_back(exp.records[next_record]);
        next_record++;
      end
      depth        <= DEPTH_W'(held.size());
      newest_final <= (held.size() != 0) && (held[$].status == ROUND_FINAL);
    end
  end

`ifdef REAL_DECODERS
  // Both decoders of the design in place of the stand-ins
  logic      [TYPES-1:0] unused_busy;
  logic      [TYPES-1:0] init_done;
  cal_rows_t             reset_weights;

  // Every user masks the rows with slot existence, so the reset table can fill every slot
  assign reset_weights = {($bits(cal_rows_t) / WEIGHT_W) {WEIGHT_RESET}};

  amb_decoder #(
      .TYPE (TYPE_X),
      .LANES(LANES)
  ) u_decoder_x (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_distance   (distance),
      .i_cluster_cap(NODE_W'(NODE_COUNT)),
      .i_weights    (reset_weights),
      .i_run        (run),
      .i_open       (open_pulse),
      .i_load_valid (load_valid[TYPE_X]),
      .o_load_ready (load_ready[TYPE_X]),
      .i_load       (load[TYPE_X]),
      .i_launch     (launch),
      .i_shape      (shape[TYPE_X]),
      .i_correlate  (window_correlate),
      .i_corr_weight(corr_weight[TYPE_X]),
      .o_corr_valid (corr_valid[TYPE_X]),
      .i_corr_ready (corr_ready[TYPE_X]),
      .o_corr       (corr[TYPE_X]),
      .o_done       (done[TYPE_X]),
      .o_corr_first (corr_first[TYPE_X]),
      .o_first_done (first_done[TYPE_X]),
      .o_mark_cycles(),
      .o_status     (status[TYPE_X]),
      .o_busy       (unused_busy[TYPE_X]),
      .o_init_done  (init_done[TYPE_X]),
      .o_passes     (),
      .i_mark_valid (mark_valid[TYPE_X]),
      .i_mark       (mark[TYPE_X]),
      .i_marks_end  (marks_end[TYPE_X]),
      .o_mark_status(mark_status[TYPE_X])
  );

  amb_decoder #(
      .TYPE (TYPE_Z),
      .LANES(LANES)
  ) u_decoder_z (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_distance   (distance),
      .i_cluster_cap(NODE_W'(NODE_COUNT)),
      .i_weights    (reset_weights),
      .i_run        (run),
      .i_open       (open_pulse),
      .i_load_valid (load_valid[TYPE_Z]),
      .o_load_ready (load_ready[TYPE_Z]),
      .i_load       (load[TYPE_Z]),
      .i_launch     (launch),
      .i_shape      (shape[TYPE_Z]),
      .i_correlate  (window_correlate),
      .i_corr_weight(corr_weight[TYPE_Z]),
      .o_corr_valid (corr_valid[TYPE_Z]),
      .i_corr_ready (corr_ready[TYPE_Z]),
      .o_corr       (corr[TYPE_Z]),
      .o_done       (done[TYPE_Z]),
      .o_corr_first (corr_first[TYPE_Z]),
      .o_first_done (first_done[TYPE_Z]),
      .o_mark_cycles(),
      .o_status     (status[TYPE_Z]),
      .o_busy       (unused_busy[TYPE_Z]),
      .o_init_done  (init_done[TYPE_Z]),
      .o_passes     (),
      .i_mark_valid (mark_valid[TYPE_Z]),
      .i_mark       (mark[TYPE_Z]),
      .i_marks_end  (marks_end[TYPE_Z]),
      .o_mark_status(mark_status[TYPE_Z])
  );

  // Give each window the W_c of its vectors from its open until the next one
  logic [WEIGHT_W-1:0] corr_weight       [TYPES] = '{WEIGHT_W'(1), WEIGHT_W'(1)};
  int                  weight_window = 0;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      weight_window = 0;
    end else if (open_pulse && run) begin
      for (int t = 0; t < TYPES; t++) begin
        corr_weight[t] <= (weight_window < exp.windows.size())
            ? WEIGHT_W'(exp.windows[weight_window].corr_weight[t]) : WEIGHT_W'(1);
      end
      weight_window++;
    end
  end

  task automatic wait_decoders();
    while (init_done != '1) @(posedge clk);
  endtask
`else
  // Decoder stand-ins: check each loaded layer and the shape, then answer with the model's corrections
  for (genvar t = 0; t < TYPES; t++) begin : g_decoder
    typedef enum int {
      DEC_IDLE,
      DEC_RUN,
      DEC_FIRST,
      DEC_WAIT
    } decoder_state_e;

    decoder_state_e state = DEC_IDLE;
    bit             opened = 1'b0;
    int             loaded = 0;
    int             window = 0;
    int             elapsed = 0;
    int             since_window_launch = 0;
    int             sent = 0;
    bit             ended = 1'b0;
    window_vec      w;

    always @(posedge clk) begin
      if (!rst_n || !run || start) begin
        state  = DEC_IDLE;
        opened = 1'b0;
        loaded = 0;
        window = 0;
        corr[t]        <= '0;
        status[t]      <= DECODE_OK;
        corr_valid[t]  <= 1'b0;
        corr_first[t]  <= 1'b0;
        done[t]        <= 1'b0;
        first_done[t]  <= 1'b0;
        load_ready[t]  <= 1'b0;
        mark_status[t] <= mark_status_t'($urandom_range(3));
      end else begin
        done[t]       <= 1'b0;
        first_done[t] <= 1'b0;
        load_ready[t] <= ($urandom_range(3) != 0);
        if (marks_end[t]) ended = 1'b1;

        // Planned decode times count from the window's launch, as the budget does
        since_window_launch = window_launch ? 0 : since_window_launch + 1;

        if (open_pulse) begin
          if (state != DEC_IDLE) fail($sformatf("type %0d: open while decoding", t));
          opened = 1'b1;
          loaded = 0;
        end

        if (load_valid[t] && load_ready[t]) begin
          layer_load_t expected;
          w = current_window(window);
          checks++;
          if (!opened) fail($sformatf("type %0d: layer loaded before open", t));
          if (w != null) begin
            if (loaded >= ((t == TYPE_X) ? w.loads_x.size() : w.loads_z.size())) begin
              fail($sformatf(
                   "type %0d window %0d: layer %0d beyond the expected loads", t, window, loaded));
            end else begin
              expected = (t == TYPE_X) ? w.loads_x[loaded] : w.loads_z[loaded];
              if (load[t] !== expected) begin
                fail($sformatf("type %0d window %0d layer %0d load differs", t, window, loaded));
                if (load[t].events !== expected.events)
                  $display("  events %h, expected %h", load[t].events, expected.events);
                if (load[t].time_code !== expected.time_code)
                  $display("  time weights %h, expected %h", load[t].time_code, expected.time_code);
                if (load[t].space_code !== expected.space_code)
                  $display(
                      "  space weights %h, expected %h", load[t].space_code, expected.space_code
                  );
                if (load[t].layer !== expected.layer)
                  $display("  layer %0d, expected %0d", load[t].layer, expected.layer);
              end
            end
          end
          loaded++;
          if (t == TYPE_X) loaded_layers++;
        end

        if (launch) begin
          w = current_window(window);
          if (w != null) begin
            expect_equal($sformatf("type %0d window %0d layers loaded", t, window), loaded,
                         (t == TYPE_X) ? w.loads_x.size() : w.loads_z.size());
            checks++;
            if (shape[t] !== w.shape[t]) begin
              fail($sformatf(
                   "type %0d window %0d shape %0d/%0d/%0d, expected %0d/%0d/%0d",
                   t,
                   window,
                   shape[t].layers,
                   shape[t].bottom_open,
                   shape[t].top_open,
                   w.shape[t].layers,
                   w.shape[t].bottom_open,
                   w.shape[t].top_open
                   ));
            end
          end
          if (state != DEC_IDLE) fail($sformatf("type %0d: launch while decoding", t));
          state   = exp.correlate ? DEC_FIRST : DEC_RUN;
          opened  = 1'b0;
          elapsed = since_window_launch;
          sent    = 0;
          ended   = 1'b0;
          mark_status[t] <= mark_status_t'($urandom_range(3));
          checks++;
          if (window_correlate !== exp.correlate) begin
            fail($sformatf(
                 "type %0d: launch with correlation %0b, expected %0b",
                 t,
                 window_correlate,
                 exp.correlate
                 ));
          end
        end else if (state == DEC_FIRST && w != null) begin
          int count;
          count = (t == TYPE_X) ? w.first_x.size() : w.first_z.size();
          elapsed++;
          if (corr_valid[t] && corr_ready[t]) begin
            sent++;
            corr_valid[t] <= 1'b0;
          end
          if (!(corr_valid[t] && !corr_ready[t])) begin
            if (sent < count && $urandom_range(3) != 0) begin
              corr_valid[t] <= 1'b1;
              corr_first[t] <= 1'b1;
              corr[t]       <= (t == TYPE_X) ? w.first_x[sent] : w.first_z[sent];
            end else begin
              corr_valid[t] <= 1'b0;
            end
          end
          if (sent == count && elapsed >= w.first_delay[t] - 1) begin
            first_done[t] <= w.first_pulse[t];
            status[t]     <= w.first_status[t];
            state = DEC_WAIT;
            sent  = 0;
          end
        end else if (state == DEC_WAIT && w != null) begin
          elapsed++;
          corr_first[t] <= 1'b0;
          if (ended && elapsed >= w.second_start[t] - 1) begin
            state = DEC_RUN;
          end
        end else if (state == DEC_RUN && w != null) begin
          int count;
          count = (t == TYPE_X) ? w.corrections_x.size() : w.corrections_z.size();
          elapsed++;
          if (corr_valid[t] && corr_ready[t]) begin
            sent++;
            corr_valid[t] <= 1'b0;
          end
          if (!(corr_valid[t] && !corr_ready[t])) begin
            if (sent < count && $urandom_range(3) != 0) begin
              corr_valid[t] <= 1'b1;
              corr_first[t] <= 1'b0;
              corr[t]       <= (t == TYPE_X) ? w.corrections_x[sent] : w.corrections_z[sent];
            end else begin
              corr_valid[t] <= 1'b0;
            end
          end
          if (sent == count && elapsed >= w.delay[t] - 1) begin
            done[t]        <= 1'b1;
            status[t]      <= w.status[t];
            mark_status[t] <= exp.correlate ? w.marks[t] : mark_status_t'($urandom_range(3));
            state = DEC_IDLE;
            window++;
            if (t == TYPE_X) total_corrections += count;
          end
        end
      end
    end
  end


  task automatic wait_decoders();
  endtask
`endif

  // Marks: every pass-1 space correction of one type reaches the other decoder in order, and
  // that decoder's end of marks follows the last of them and the end of pass 1
  int mark_count = 0;
  int marks_end_count = 0;
  int overflow_count = 0;
  int first_taken = 0;

  for (genvar t = 0; t < TYPES; t++) begin : g_marks
    localparam int SOURCE = TYPES - 1 - t;
    mark_t       expected            [$];
    correction_t first_owed          [$];
    int          sb_cycle = 0;
    int          launch_at = 0;
    int          source_done_at = -1;
    int          sb_launches = 0;
    int          sb_commits = 0;
    bit          ended = 1'b0;
    window_vec   w;

    always @(posedge clk) begin
      sb_cycle++;
      if (!rst_n || !run || start) begin
        expected.delete();
        ended          = 1'b0;
        source_done_at = -1;
        if (!rst_n || start) begin
          sb_launches = 0;
          sb_commits  = 0;
        end
      end else begin
        if (launch) begin
          w = current_window(sb_launches);
          sb_launches++;
          launch_at      = sb_cycle;
          source_done_at = -1;
          ended          = 1'b0;
          checks++;
          if (expected.size() != 0) fail($sformatf("type %0d: %0d marks lost", t, expected.size()));
          expected.delete();
          first_owed.delete();
          if (w != null && exp.correlate) begin
            first_owed = (SOURCE == TYPE_X) ? w.first_x : w.first_z;
          end
        end

        // Take the source's pass-1 corrections at once
        if (corr_valid[SOURCE] && corr_first[SOURCE]) begin
          checks++;
          if (!corr_ready[SOURCE]) begin
            fail($sformatf("type %0d: pass-1 correction held back", SOURCE));
          end else begin
            first_taken++;
`ifdef REAL_DECODERS
            // The decoders of the design must give the model's pass 1 with its marked qubits
            begin
              int found[$];
              found = first_owed.find_first_index(item) with (item == corr[SOURCE]);
              checks++;
              if (found.size() == 0) begin
                fail($sformatf(
                     "type %0d: pass-1 correction %0d/%0d/%0d not in the model's pass 1",
                     SOURCE,
                     corr[SOURCE].kind,
                     corr[SOURCE].layer,
                     corr[SOURCE].index
                     ));
              end else begin
                first_owed.delete(found[0]);
              end
            end
`endif
            if (corr[SOURCE].kind == CORR_SPACE) begin
              mark_t item;
              item.layer = corr[SOURCE].layer;
              item.qubit = corr[SOURCE].index;
              expected.push_back(item);
            end
          end
        end
        if (first_done[SOURCE]) begin
          source_done_at = sb_cycle;
`ifdef REAL_DECODERS
          expect_equal($sformatf("type %0d pass-1 corrections missing at its end", SOURCE),
                       first_owed.size(), 0);
`endif
        end

        if (mark_valid[t]) begin
          mark_count++;
          checks++;
          if (!exp.correlate) begin
            fail($sformatf("type %0d: mark without correlation", t));
          end else if (ended) begin
            fail($sformatf("type %0d: mark after the end of marks", t));
          end else if (expected.size() == 0) begin
            fail($sformatf("type %0d: mark %0d/%0d with none sent", t, mark[t].layer, mark[t].qubit
                 ));
          end else begin
            mark_t item;
            item = expected.pop_front();
            if (mark[t] !== item) begin
              fail($sformatf(
                   "type %0d: mark %0d/%0d, expected %0d/%0d",
                   t,
                   mark[t].layer,
                   mark[t].qubit,
                   item.layer,
                   item.qubit
                   ));
            end
          end
        end

        if (marks_end[t]) begin
          bit no_source;
          marks_end_count++;
          checks++;
          no_source = (w == null) || (w.shape[SOURCE].layers < (w.shape[SOURCE].bottom_open ? 2 : 1));
          if (!exp.correlate) begin
            fail($sformatf("type %0d: end of marks without correlation", t));
          end else if (ended) begin
            fail($sformatf("type %0d: marks ended twice in one window", t));
          end else if (expected.size() != 0) begin
            fail($sformatf("type %0d: marks ended with %0d still owed", t, expected.size()));
          end else if (no_source) begin
            if (sb_cycle - launch_at > MARKS_END_LATENCY) begin
              fail($sformatf(
                   "type %0d: marks ended %0d cycles after a launch without a source graph",
                   t,
                   sb_cycle - launch_at
                   ));
            end
          end else if (source_done_at < 0) begin
            fail($sformatf("type %0d: marks ended before pass 1 of type %0d", t, SOURCE));
          end else if (sb_cycle - source_done_at > MARKS_END_LATENCY) begin
            fail($sformatf(
                 "type %0d: marks ended %0d cycles after pass 1 of type %0d",
                 t,
                 sb_cycle - source_done_at,
                 SOURCE
                 ));
          end
          ended = 1'b1;
        end

        // Count a list overflow once, with the commit of its window
        if (window_commit || mark_overflow[t]) begin
          window_vec c;
          bit        overflow;
          c        = current_window(sb_commits);
          overflow = window_commit && exp.correlate && c != null && c.marks[t].overflow;
          expect_equal($sformatf("type %0d overflow count at commit %0d", t, sb_commits),
                       mark_overflow[t], overflow);
          if (mark_overflow[t]) overflow_count++;
          if (window_commit && exp.correlate) begin
            expect_equal($sformatf("type %0d marks ended before commit %0d", t, sb_commits), ended,
                         1);
          end
        end
        if (window_commit) sb_commits++;
      end
    end
  end

  // Committed windows whose marker has not left, kept across the end of a run
  window_vec pending    [          TYPES] [    $];
  int        pending_exp[          TYPES] [    $];
  bit        pending_cut[          TYPES] [    $];
  int        commits_of [MAX_EXPERIMENTS];
  int        markers_of [MAX_EXPERIMENTS] [TYPES];

  initial begin
    for (int e = 0; e < MAX_EXPERIMENTS; e++) begin
      commits_of[e] = 0;
      for (int t = 0; t < TYPES; t++) markers_of[e][t] = 0;
    end
  end

  // Window events, budget and FINAL record. A commit in the cycle the run ends still counts.
  always @(posedge clk) begin
    if (!rst_n || start) begin
      launches         = 0;
      commits          = 0;
      finals           = 0;
      final_seen       = 1'b0;
      lost_seen        = 1'b0;
      exp_cycle        = 0;
      ready_cycle      = -1;
      released_rounds  = 0;
      decoder_launches = 0;
    end else begin
      exp_cycle++;

      // Window k launches once window k-1 has committed and the queue holds round kd+2d-1 or the
      // FINAL record
      if (window_launch) begin
        checks++;
        if (ready_cycle < 0) begin
          fail($sformatf("window %0d launched before its last record was queued", launches));
        end else if (exp_cycle - ready_cycle > LAUNCH_ALLOWANCE) begin
          fail($sformatf(
               "window %0d launched %0d cycles after its last record and the previous commit",
               launches,
               exp_cycle - ready_cycle
               ));
        end else begin
          launches_timed++;
          if (exp_cycle - ready_cycle > launch_delay_max) begin
            launch_delay_max = exp_cycle - ready_cycle;
          end
        end
        ready_cycle = -1;
        launches++;
        launch_cycle = exp_cycle;
      end
      if (launch) begin
        decoder_launches++;
        checks++;
        if (lost_seen) fail("decoders started after the patch-lost event");
      end
      if (window_commit) begin
        window_vec w;
        w = current_window(commits);
        if (w != null) begin
          expect_equal($sformatf("outcome of committed window %0d", commits), w.outcome, END_FINAL);
          expect_equal($sformatf("commit round of window %0d", commits), commit_round,
                       w.first + w.commit - 1);
        end
        checks++;
        if (!commit_any) fail("commit without the any-commit flag");
        for (int t = 0; t < TYPES; t++) begin
          pending[t].push_back(w);
          pending_exp[t].push_back(exp_index);
          pending_cut[t].push_back(!run);
        end
        commits_of[exp_index]++;
        if (exp_cycle - launch_cycle > exp.budget) begin
          fail($sformatf(
               "window %0d committed after %0d cycles, budget %0d",
               commits,
               exp_cycle - launch_cycle,
               exp.budget
               ));
        end
        commits++;
        commit_cycle = exp_cycle;
        total_windows++;
      end
      if (ready_cycle < 0 && run && commits >= launches && (newest_final
          || released_rounds + int'(depth) >= (launches + 2) * exp.distance)) begin
        ready_cycle = exp_cycle;
      end
      if (release_pulse) released_rounds += int'(release_count);
      if (lost_budget || lost_capped) begin
        window_vec w;
        w = current_window(launches - 1);
        checks++;
        if (w != null && w.outcome == END_BUDGET_LOAD) begin
          // The budget runs out while the layers load, so the decoders never start
          expect_equal("budget lost during the load", lost_budget, 1);
          expect_equal("decoder starts of the window lost in its load", decoder_launches,
                       launches - 1);
          losses_in_load++;
        end else if (w != null) begin
          expect_equal("outcome of the lost window", w.outcome,
                       lost_budget ? END_BUDGET : END_CAPPED);
        end
        if (lost_budget && exp_cycle - launch_cycle <= exp.budget) begin
          fail($sformatf(
               "budget lost after %0d cycles, budget %0d", exp_cycle - launch_cycle, exp.budget));
        end
        if (lost_seen) fail("second patch-lost event");
        lost_seen = 1'b1;
      end
      if (final_valid) begin
        window_vec w;
        w = current_window(markers[TYPE_X]);
        finals++;
        if (w != null) begin
          expect_equal("FINAL record in a final window", w.final_flag, 1);
          expect_equal("final round", final_round, w.final_round);
          expect_equal("final basis", final_basis, w.final_basis);
          expect_equal("final raw parity", final_raw, w.final_raw);
        end
        final_seen = 1'b1;
      end
    end
  end

  // Trace of each type: a window's corrections in any order, then its marker. A committed window
  // completes its trace after the run ends, within one cycle an entry plus a margin.
  for (genvar t = 0; t < TYPES; t++) begin : g_trace
    trace_t collected     [$];
    int     deadline = -1;

    always @(posedge clk) begin
      if (!rst_n) begin
        collected.delete();
        pending[t].delete();
        pending_exp[t].delete();
        pending_cut[t].delete();
        markers[t] = 0;
        deadline   = -1;
      end else begin
        if (start) begin
          markers[t] = 0;
        end

        // Give the windows of an ended run a deadline for their markers
        if (!run || start) begin
          int owed;
          owed = 0;
          for (int k = 0; k < pending[t].size(); k++) begin
            owed += 1 + ((t == TYPE_X) ? pending[t][k].trace_x.size() : pending[t][k].trace_z.size());
            if (!pending_cut[t][k]) begin
              pending_cut[t][k] = 1'b1;
              deadline          = cycles + owed + DRAIN_MARGIN;
            end
          end
        end
        if (deadline >= 0 && pending[t].size() != 0 && cycles > deadline) begin
          fail($sformatf(
               "type %0d: marker of a committed window missing %0d cycles after the run ended",
               t,
               DRAIN_MARGIN
               ));
          deadline = -1;
        end

        if (trace_valid[t]) begin
          if (pending[t].size() == 0) begin
            fail($sformatf(
                 "type %0d trace entry %0d/%0d/%0d with no committed window waiting",
                 t,
                 trace[t].kind,
                 trace[t].round,
                 trace[t].index
                 ));
          end else if (trace[t].kind == CORR_MARKER) begin
            window_vec w;
            trace_t    expected[$];
            w = pending[t][0];
            if (w != null) begin
              expected = (t == TYPE_X) ? w.trace_x : w.trace_z;
              collected.sort();
              expect_equal($sformatf("type %0d window at round %0d trace entries", t, w.first),
                           collected.size(), expected.size());
              for (int n = 0; n < collected.size() && n < expected.size(); n++) begin
                checks++;
                if (collected[n] !== expected[n]) begin
                  fail($sformatf(
                       "type %0d window at round %0d entry %0d: %0d/%0d/%0d, expected %0d/%0d/%0d",
                       t,
                       w.first,
                       n,
                       collected[n].kind,
                       collected[n].round,
                       collected[n].index,
                       expected[n].kind,
                       expected[n].round,
                       expected[n].index
                       ));
                end
              end
              expect_equal($sformatf("type %0d marker round", t), trace[t].round, w.first);
              expect_equal($sformatf("type %0d marker count", t), trace[t].index, w.commit);
              expect_equal($sformatf("type %0d marker generation", t), trace[t].generation,
                           w.generation);
              expect_equal($sformatf("type %0d marker marks", t), trace[t].marks,
                           experiments[pending_exp[t][0]].correlate ? w.marks[t] : 2'b00);
              if (w.final_flag && !pending_cut[t][0]) begin
                expect_equal($sformatf("type %0d FINAL record ahead of the marker", t), final_seen,
                             1);
              end
            end
            markers_of[pending_exp[t][0]][t]++;
            if (pending_exp[t][0] == exp_index) begin
              markers[t]++;
            end
            void'(pending[t].pop_front());
            void'(pending_exp[t].pop_front());
            void'(pending_cut[t].pop_front());
            collected.delete();
            if (pending[t].size() == 0) begin
              deadline = -1;
            end
          end else begin
            collected.push_back(trace[t]);
            trace_entries++;
          end
        end
      end
    end
  end

  // Nothing but the trace of committed windows leaves the unit while the run is low
  always @(posedge clk) begin
    if (!run) begin
      run_low_cycles++;
    end else begin
      run_low_cycles = 0;
    end
    if (rst_n && run_low_cycles > 1) begin
      checks++;
      if (final_valid || launch || open_pulse || rd_valid || load_valid != '0 || release_pulse
          || window_commit) begin
        fail("output active while the run is low");
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Run one experiment from its start pulse to its end
  task automatic run_experiment(int index, bit after_reset);
    int expected_windows;
    exp       = experiments[index];
    exp_index = index;
    $display("window: experiment %0d, d=%0d, init basis %0d, %0d rounds, %0d windows, end %0d",
             index, exp.distance, exp.init_basis, exp.records.size(), exp.windows.size(),
             exp.end_kind);
    distance   <= DIST_W'(exp.distance);
    init_basis <= basis_e'(exp.init_basis);
    correlate  <= exp.correlate;
    budget     <= CYCLE_W'(exp.budget);
    if (!after_reset) begin
      wait_cycles(3);
    end
    run   <= 1'b1;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    // Let the monitors take the start pulse before their counts are read
    @(posedge clk);

    expected_windows = (exp.end_kind == END_FINAL) ? exp.windows.size() : exp.end_window;
    case (exp.end_kind)
      END_CUT: begin
        while (!(commits > exp.end_window && exp_cycle - commit_cycle >= exp.abandon_after)) begin
          @(posedge clk);
        end
        cuts++;
        if (pending[TYPE_X].size() != 0 || pending[TYPE_Z].size() != 0) begin
          cuts_in_trace++;
        end
      end
      END_FINAL: begin
        while (!(window_done && markers[TYPE_X] == expected_windows
                 && markers[TYPE_Z] == expected_windows)) begin
          @(posedge clk);
        end
        wait_cycles(SETTLE_CYCLES);
        expect_equal("queue depth after the final window", depth, 0);
        expect_equal("FINAL records sent", finals, 1);
      end
      END_BUDGET, END_CAPPED, END_BUDGET_LOAD: begin
        while (!lost_seen) @(posedge clk);
        wait_cycles(SETTLE_CYCLES);
      end
      default: begin
        while (!(launches > exp.end_window && markers[TYPE_X] == exp.end_window
                 && markers[TYPE_Z] == exp.end_window
                 && exp_cycle - launch_cycle >= exp.abandon_after)) begin
          @(posedge clk);
        end
      end
    endcase

    expect_equal("windows committed", commits,
                 expected_windows + ((exp.end_kind == END_CUT) ? 1 : 0));

    // The markers of a cut run are counted once its trace has drained
    if (exp.end_kind != END_CUT) begin
      expect_equal("X markers", markers[TYPE_X], expected_windows);
      expect_equal("Z markers", markers[TYPE_Z], expected_windows);
    end
    if (exp.end_kind == END_RESET) begin
      rst_n <= 1'b0;
      run   <= 1'b0;
      wait_cycles(RESET_CYCLES);
      rst_n <= 1'b1;
    end else if (exp.end_kind == END_CUT) begin
      run <= 1'b0;
      wait_cycles(exp.restart_after);
    end else begin
      run <= 1'b0;
      wait_cycles(SETTLE_CYCLES);
    end
  endtask

  initial begin
    string vectors;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      vectors = "window_vectors.txt";
    end
    read_vectors(vectors);
    $display("window: %0d experiments from %s", experiments.size(), vectors);

    exp = experiments[0];
    wait_cycles(RESET_CYCLES + 1);
    rst_n <= 1'b1;
    wait_cycles(2);
    wait_decoders();

    for (int e = 0; e < experiments.size(); e++) begin
      run_experiment(e, e > 0 && experiments[e-1].end_kind == END_RESET);
    end

    // Every committed window of a cut run has its marker
    for (
        int k = 0;
        k < SETTLE_CYCLES * 50 && (pending[TYPE_X].size() != 0 || pending[TYPE_Z].size() != 0);
        k++
    ) begin
      @(posedge clk);
    end
    for (int e = 0; e < experiments.size(); e++) begin
      if (experiments[e].end_kind == END_CUT) begin
        for (int t = 0; t < TYPES; t++) begin
          expect_equal($sformatf("experiment %0d type %0d markers after the cut", e, t),
                       markers_of[e][t], experiments[e].end_window + 1);
        end
        expect_equal($sformatf("experiment %0d windows committed before the cut", e), commits_of[e],
                     experiments[e].end_window + 1);
      end
    end
    $display("window: %0d table holds, %0d cycles with rounds queued and the table not ready",
             table_holds, table_waits);
    $display("window: %0d launches timed, at most %0d cycles after the launch rule held",
             launches_timed, launch_delay_max);
    $display("window: %0d windows lost on their budget while loading", losses_in_load);
    checks++;
    if (launches_timed == 0) fail("no window launch was timed");
    checks++;
    if (table_holds != 0 && table_waits == 0) fail("no table hold met a queued round");

    if (cuts != 0) begin
      $display("window: %0d runs cut after a commit, %0d of them before its markers left", cuts,
               cuts_in_trace);
      checks++;
      if (cuts_in_trace == 0) fail("no run was cut between a commit and its markers");
    end

    $display(
        "window: %0d pass-1 corrections taken, %0d marks sent, %0d ends of marks, %0d overflows counted",
        first_taken, mark_count, marks_end_count, overflow_count);
    $display(
        "window: %0d windows committed, %0d trace entries, %0d layers loaded, %0d corrections answered by the stand-ins, %0d checks",
        total_windows, trace_entries, loaded_layers, total_corrections, checks);
    if (errors == 0) begin
      $display("PASS: window manager, %0d experiments", experiments.size());
    end else begin
      $display("FAIL: window manager, %0d errors", errors);
    end
    $finish;
  end

endmodule
