// Decoder smoke testbench

`timescale 1ns / 1ps

module tb_decoder_smoke;
  import amb_pkg::*;

`ifdef SMOKE_LANES
  localparam int unsigned LANES = `SMOKE_LANES;
`else
  localparam int unsigned LANES = 4;
`endif
`ifdef SMOKE_TYPE
  localparam stab_type_e TYPE = stab_type_e'(`SMOKE_TYPE);
`else
  localparam stab_type_e TYPE = TYPE_X;
`endif
`ifdef SMOKE_DISTANCE
  localparam int unsigned DISTANCE = `SMOKE_DISTANCE;
`else
  localparam int unsigned DISTANCE = 11;
`endif
  localparam int unsigned WATCHDOG = 50_000;
  localparam int unsigned PHASES = 6;

  logic                        clk;
  logic                        rst_n;
  logic                        run;
  logic                        open;
  logic                        load_valid;
  logic                        load_ready;
  layer_load_t                 load;
  logic                        launch;
  window_shape_t               shape;
  logic                        corr_valid;
  logic                        corr_ready;
  correction_t                 corr;
  logic                        done;
  decode_status_e              status;
  logic                        busy;
  logic                        init_done;
  logic           [NODE_W-1:0] cluster_cap;
  cal_rows_t                   weights;
  logic           [      15:0] passes;

  int                          errors;
  int                          windows;
  int unsigned                 cycles;
  int unsigned                 window_cycles;
  int unsigned                 phase_cycles      [PHASES];
  int unsigned                 phase_total       [PHASES];
  int                          peel_all          [     $];
  int unsigned                 decode_total;
  int unsigned                 decode_max;
  int unsigned                 load_total;
  int unsigned                 decode_budget;
  int unsigned                 window_budget;
  int unsigned                 window_max_budget;
  int unsigned                 arrival;
  int                          received          [     $];
  int                          decode_all        [     $];
  int                          window_all        [     $];
  bit                          growth_ok;

  tb_grow_rate #(
      .LANES(LANES)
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
`endif

  amb_decoder #(
      .TYPE (TYPE),
      .LANES(LANES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_distance   (DIST_W'(DISTANCE)),
      .i_cluster_cap(cluster_cap),
      .i_weights    (weights),
      .i_run        (run),
      .i_open       (open),
      .i_load_valid (load_valid),
      .o_load_ready (load_ready),
      .i_load       (load),
      .i_launch     (launch),
      .i_shape      (shape),
      .i_correlate  (1'b0),
      .i_corr_weight('0),
      .i_marks_end  (1'b0),
      .o_corr_valid (corr_valid),
      .i_corr_ready (corr_ready),
      .o_corr       (corr),
      .o_done       (done),
      .o_corr_first (),
      .o_first_done (),
      .o_mark_cycles(),
      .o_status     (status),
      .o_busy       (busy),
      .o_init_done  (init_done),
      .o_passes     (passes),
      .i_mark_valid (1'b0),
      .i_mark       ('0),
      .o_mark_status()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Collect corrections, with a stalling sink
  always @(posedge clk) begin
    corr_ready <= ($urandom_range(0, 4) != 0);
    if (rst_n && corr_valid && corr_ready) begin
      received.push_back({corr.kind, corr.layer, corr.index});
    end
  end

  // Cycles by phase: load, zero-weight fusion, activity, growth, drain, peel
  always @(posedge clk) begin
    cycles        <= cycles + 1;
    window_cycles <= window_cycles + 1;
    if (busy) begin
      if (u_dut.state_r == 3'd2) begin
        phase_cycles[0] <= phase_cycles[0] + 1;
      end else if (u_dut.state_r == 3'd3 && u_dut.u_grow.u_ctrl.phase_r == 3'd1) begin
        phase_cycles[1] <= phase_cycles[1] + 1;
      end else if (u_dut.state_r == 3'd3 && u_dut.u_grow.u_ctrl.phase_r == 3'd2) begin
        phase_cycles[2] <= phase_cycles[2] + 1;
      end else if (u_dut.state_r == 3'd3) begin
        phase_cycles[3] <= phase_cycles[3] + 1;
      end else if (u_dut.state_r == 3'd4) begin
        phase_cycles[4] <= phase_cycles[4] + 1;
      end else begin
        phase_cycles[5] <= phase_cycles[5] + 1;
      end
    end
    if (window_cycles > WATCHDOG) begin
      $error("watchdog: window %0d did not finish", windows);
      $display("FAIL");
      $finish;
    end
  end

  // Print mean, 99th percentile (nearest rank) and worst of one measure over the windows
  function automatic void figure(string what, int values[$], int unsigned mean_target,
                                 int unsigned max_target);
    int     sorted[$];
    longint sum;
    string  line;
    sorted = values;
    sorted.sort();
    sum = 0;
    foreach (sorted[k]) sum += sorted[k];
    if (sorted.size() == 0) return;
    line = $sformatf(
        "FIGURE %s type=%s mean=%0.1f p99=%0d max=%0d windows=%0d",
        what,
        TYPE == TYPE_X ? "x" : "z",
        real'(sum) / sorted.size(),
        sorted[(sorted.size()*99+99)/100-1],
        sorted[$],
        sorted.size()
    );
    if (mean_target != 0) line = {line, $sformatf(" target_mean=%0d", mean_target)};
    if (max_target != 0) line = {line, $sformatf(" target_max=%0d", max_target)};
    $display("%s", line);
  endfunction

  initial begin
    string                        path;
    string                        tag;
    int                           fd;
    int                           code;
    int                           layers;
    int                           bottom_open;
    int                           top_open;
    int                           cap;
    int                           want_status;
    int                           want_count;
    int                           want_passes;
    int                           defect_total;
    int                           layer;
    int                           kind;
    int                           index;
    int                           expected     [$];
    logic        [   MAX_ANC-1:0] events;
    logic        [ 2*MAX_ANC-1:0] time_bits;
    logic        [2*MAX_DATA-1:0] space_bits;
    int unsigned                  load_start;
    int unsigned                  launch_start;

    errors       = 0;
    windows      = 0;
    cycles       = 0;
    decode_total = 0;
    decode_max   = 0;
    load_total   = 0;
    if (!$value$plusargs("decode_budget=%d", decode_budget)) begin
      decode_budget = 0;
    end
    if (!$value$plusargs("window_budget=%d", window_budget)) begin
      window_budget = 0;
    end
    if (!$value$plusargs("window_max_budget=%d", window_max_budget)) begin
      window_max_budget = 0;
    end
    if (!$value$plusargs("arrival=%d", arrival)) begin
      arrival = 0;
    end
    for (int p = 0; p < PHASES; p++) begin
      phase_cycles[p] = 0;
      phase_total[p]  = 0;
    end
    rst_n       = 1'b0;
    run         = 1'b0;
    open        = 1'b0;
    load_valid  = 1'b0;
    load        = '0;
    launch      = 1'b0;
    shape       = '0;
    cluster_cap = NODE_W'(NODE_COUNT);
    for (int a = 0; a < MAX_ANC; a++) begin
      weights[a].slot   = {SLOT_COUNT{WEIGHT_RESET}};
      weights[a].second = WEIGHT_RESET;
    end

    if (!$value$plusargs("windows=%s", path)) begin
      $fatal(1, "no +windows= file given");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    $display("tb_decoder_smoke: type %0d, distance %0d, %0d lanes, windows %s", TYPE, DISTANCE,
             LANES, path);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!init_done);
    $display("tb_decoder_smoke: clear pass done after %0d cycles", cycles);
    run <= 1'b1;
    @(posedge clk);

    // Take the expanded weight table, then the windows, each of which can change the table
    code = $fscanf(fd, "%s", tag);
    if (code == 1 && tag == "T") begin
      code = $fscanf(fd, "%h", weights);
      code = $fscanf(fd, "%s", tag);
    end
    while (code == 1 && (tag == "W" || tag == "T")) begin
      // Take a new weight table between windows
      if (tag == "T") begin
        if ($fscanf(fd, "%h", weights) != 1) begin
          $fatal(1, "malformed weight table after window %0d", windows);
        end
        code = $fscanf(fd, "%s", tag);
        continue;
      end
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          layers,
          bottom_open,
          top_open,
          cap,
          want_status,
          want_count,
          defect_total,
          want_passes
      );
      window_cycles = 0;
      expected.delete();
      received.delete();

      // Open the window and load its layers
      open        <= 1'b1;
      cluster_cap <= NODE_W'(cap);
      @(posedge clk);
      open <= 1'b0;
      load_start = cycles;
      code       = $fscanf(fd, "%s", tag);
      while (code == 1 && tag == "L") begin
        code = $fscanf(fd, "%d %h %h %h", layer, events, time_bits, space_bits);
        load.layer      <= LAYER_W'(layer);
        load.events     <= events;
        load.time_code  <= time_bits;
        load.space_code <= space_bits;
        // The buffer half of a window arrives one round at a time
        if (arrival != 0 && layer >= layers / 2) begin
          repeat (arrival) @(posedge clk);
        end
        load_valid <= 1'b1;
        do @(posedge clk); while (!load_ready);
        load_valid <= 1'b0;
        code = $fscanf(fd, "%s", tag);
      end
      while (code == 1 && tag == "C") begin
        code = $fscanf(fd, "%d %d %d", kind, layer, index);
        expected.push_back((kind << (LAYER_W + DATA_W)) | (layer << DATA_W) | index);
        code = $fscanf(fd, "%s", tag);
      end

      // Decode
      for (int p = 0; p < PHASES; p++) begin
        phase_cycles[p] = 0;
      end
      shape.layers      <= LAYER_W'(layers);
      shape.bottom_open <= bottom_open[0];
      shape.top_open    <= top_open[0];
      launch            <= 1'b1;
      launch_start = cycles;
      @(posedge clk);
      launch <= 1'b0;
      do @(posedge clk); while (!done);
      decode_total += cycles - launch_start;
      load_total += launch_start - load_start;
      if (cycles - launch_start > decode_max) begin
        decode_max = cycles - launch_start;
      end
      decode_all.push_back(cycles - launch_start);
      window_all.push_back(cycles - load_start);
      u_grow_rate.add_passes(int'(passes));
      @(posedge clk);

      received.sort();
      expected.sort();
      if (passes != 16'(want_passes)) begin
        errors++;
        $error("window %0d: %0d growth passes, expected %0d", windows, passes, want_passes);
      end
      if (received != expected || status != decode_status_e'(want_status)) begin
        errors++;
        $error("window %0d: %0d corrections, status %0d, expected %0d, status %0d", windows,
               received.size(), status, expected.size(), want_status);
        foreach (expected[k]) begin
          if (!(expected[k] inside {received})) begin
            $display("  missing kind %0d layer %0d index %0d", expected[k] >> 12,
                     (expected[k] >> 7) & 31, expected[k] & 127);
          end
        end
        foreach (received[k]) begin
          if (!(received[k] inside {expected})) begin
            $display("  extra   kind %0d layer %0d index %0d", received[k] >> 12,
                     (received[k] >> 7) & 31, received[k] & 127);
          end
        end
      end
      for (int p = 0; p < PHASES; p++) begin
        phase_total[p] += phase_cycles[p];
      end
      peel_all.push_back(int'(phase_cycles[5]));
      $display(
          "tb_decoder_smoke: window %0d, %0d layers, %0d defects, %0d corrections, %0d passes, cycles scrub %0d zero %0d activity %0d growth %0d drain %0d peel %0d",
          windows, layers, defect_total, received.size(), passes, phase_cycles[0], phase_cycles[1],
          phase_cycles[2], phase_cycles[3], phase_cycles[4], phase_cycles[5]);
      $display("tb_decoder_smoke: window %0d, load %0d, decode %0d, load and decode %0d cycles",
               windows, window_all[$] - decode_all[$], decode_all[$], window_all[$]);
      windows++;
    end
    // The file ends in X, so a cut or malformed file cannot pass on the windows before the fault
    if (code != 1 || tag != "X") begin
      $error("window file ends without its X line, after window %0d", windows);
      errors++;
    end
    $fclose(fd);

`ifndef AMB_RAM_MACROS
    u_front_check.report("tb_decoder_smoke");
`endif
    u_grow_rate.report("tb_decoder_smoke", TYPE == TYPE_X ? "x" : "z", growth_ok);
    if (!growth_ok) begin
      $error("growth figures could not be measured");
      errors++;
    end
    $display(
        "tb_decoder_smoke: mean cycles per window by phase: scrub %0d zero %0d activity %0d growth %0d drain %0d peel %0d",
        phase_total[0] / windows, phase_total[1] / windows, phase_total[2] / windows,
        phase_total[3] / windows, phase_total[4] / windows, phase_total[5] / windows);
    $display(
        "tb_decoder_smoke: mean load %0d, mean decode %0d, maximum decode %0d, mean load and decode %0d cycles",
        load_total / windows, decode_total / windows, decode_max,
        (load_total + decode_total) / windows);
    if (decode_budget != 0 && decode_total / windows > decode_budget) begin
      $error("mean decode of %0d cycles is over the budget of %0d", decode_total / windows,
             decode_budget);
      errors++;
    end
    if (window_budget != 0 && (load_total + decode_total) / windows > window_budget) begin
      $error("mean load and decode of %0d cycles is over the budget of %0d",
             (load_total + decode_total) / windows, window_budget);
      errors++;
    end
    figure("decode", decode_all, decode_budget, 0);
    figure("window", window_all, window_budget, window_max_budget);
    figure("peel", peel_all, 0, 0);
    if (window_max_budget != 0) begin
      foreach (window_all[k]) begin
        if (window_all[k] > window_max_budget) begin
          $error("window %0d: load and decode of %0d cycles is over the budget of %0d", k,
                 window_all[k], window_max_budget);
          errors++;
        end
      end
    end
    $display("tb_decoder_smoke: %0d windows, %0d mismatches", windows, errors);
    if (errors == 0 && windows > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
