// Front-end chain testbench

`timescale 1ns / 1ps

module tb_front;
  import amb_pkg::*;

  localparam time CLOCK_PERIOD = 12.5ns;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned ROUND_CYCLES = 80;
  localparam int unsigned HOT_W = 9;
  localparam int unsigned COUNTERS = 8;

  logic                           clk;
  logic                           rst_n;
  logic                           run;
  logic                           start;
  logic                           initializing;
  logic        [      DIST_W-1:0] distance;
  basis_e                         init_basis;

  // Stream and records
  logic                           s_tvalid;
  logic                           s_tready;
  logic        [      WORD_W-1:0] s_tdata;
  logic                           s_tlast;
  logic                           rec_valid;
  logic                           rec_ready;
  round_rec_t                     rec;
  logic                           ready_x;
  logic                           ready_z;
  logic                           valid_x;
  logic                           valid_z;
  detect_out_t                    out_x;
  detect_out_t                    out_z;
  logic                           init_done_x;
  logic                           init_done_z;

  // Queue
  logic                           rd_valid;
  logic        [QUEUE_ADDR_W-1:0] rd_offset;
  logic                           rd_out_valid;
  queue_rec_t                     rd_rec;
  logic        [     DEPTH_W-1:0] depth;
  logic                           newest_final;
  logic                           overflow;
  logic        [    COUNTERS-1:0] pulses;
  logic                           lost_link;
  logic                           lost_start;

  int unsigned                    cycle;
  int unsigned                    errors;
  int unsigned                    counts         [COUNTERS];
  int unsigned                    expected_counts[COUNTERS];
  int unsigned                    last_end_cycle;
  int unsigned                    latency_min;
  int unsigned                    latency_max;
  int unsigned                    increments;
  logic        [     DEPTH_W-1:0] depth_seen_r;

  queue_rec_t                     expected_q     [       $];

  amb_ingest u_ingest (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_s_tvalid       (s_tvalid),
      .o_s_tready       (s_tready),
      .i_s_tdata        (s_tdata),
      .i_s_tlast        (s_tlast),
      .i_run            (run),
      .i_start          (start),
      .i_enable         (run),
      .i_patch_lost     (1'b0),
      .i_initializing   (initializing),
      .i_distance       (distance),
      .i_round_timeout  (CYCLE_W'(240)),
      .i_start_timeout  (32'd80000),
      .i_link_limit     (8'd8),
      .o_rec_valid      (rec_valid),
      .i_rec_ready      (rec_ready),
      .o_rec            (rec),
      .o_first_round    (),
      .o_lost_link      (lost_link),
      .o_lost_start     (lost_start),
      .o_count_ok       (pulses[0]),
      .o_count_crc      (pulses[1]),
      .o_count_length   (pulses[2]),
      .o_count_header   (pulses[3]),
      .o_count_duplicate(pulses[4]),
      .o_count_late     (pulses[5]),
      .o_count_gap      (pulses[6]),
      .o_count_timeout  (pulses[7])
  );

  assign rec_ready = ready_x && ready_z;

  amb_detect #(
      .TYPE(TYPE_X)
  ) u_detect_x (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_run          (run),
      .i_start        (start),
      .i_distance     (distance),
      .i_init_basis   (init_basis),
      .i_hot_threshold(HOT_W'(128)),
      .i_valid        (rec_valid && rec_ready),
      .o_ready        (ready_x),
      .i_rec          (rec),
      .o_valid        (valid_x),
      .o_out          (out_x),
      .o_hot_rise     (),
      .o_init_done    (init_done_x)
  );

  amb_detect #(
      .TYPE(TYPE_Z)
  ) u_detect_z (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_run          (run),
      .i_start        (start),
      .i_distance     (distance),
      .i_init_basis   (init_basis),
      .i_hot_threshold(HOT_W'(128)),
      .i_valid        (rec_valid && rec_ready),
      .o_ready        (ready_z),
      .i_rec          (rec),
      .o_valid        (valid_z),
      .o_out          (out_z),
      .o_hot_rise     (),
      .o_init_done    (init_done_z)
  );

  amb_synq u_synq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_run          (run),
      .i_wr_valid     (valid_x),
      .i_wr_x         (out_x),
      .i_wr_z         (out_z),
      .i_rd_valid     (rd_valid),
      .i_rd_offset    (rd_offset),
      .o_rd_valid     (rd_out_valid),
      .o_rd_rec       (rd_rec),
      .i_release      (1'b0),
      .i_release_count('0),
      .o_depth        (depth),
      .o_newest_final (newest_final),
      .o_overflow     (overflow)
  );

  assign initializing = !(init_done_x && init_done_z);

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Stop a hung test
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("FAIL: watchdog after %0d cycles", cycle);
    $fatal(1, "watchdog");
  end

  // Measure from the last word of a frame to the queue depth that counts its record
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_tvalid && s_tready && s_tlast) begin
        last_end_cycle = cycle;
      end
      if (depth == depth_seen_r + 1'b1) begin
        int unsigned latency;
        latency = cycle - last_end_cycle;
        increments++;
        if (latency < latency_min) begin
          latency_min = latency;
        end
        if (latency > latency_max) begin
          latency_max = latency;
        end
      end
      for (int k = 0; k < COUNTERS; k++) begin
        if (pulses[k]) begin
          counts[k]++;
        end
      end
      if (overflow || lost_link || lost_start) begin
        $display("ERROR: patch-lost event at cycle %0d", cycle);
        errors++;
      end
      if (valid_x != valid_z) begin
        $display("ERROR: X and Z detection out of step at cycle %0d", cycle);
        errors++;
      end
    end
    depth_seen_r <= depth;
  end

  // Compare the whole records read back from the queue
  always @(posedge clk) begin
    if (rst_n && rd_out_valid) begin
      queue_rec_t expected;
      if (expected_q.size() == 0) begin
        $display("ERROR: more records read than expected");
        errors++;
      end else begin
        expected = expected_q.pop_front();
        if (rd_rec !== expected) begin
          $display("ERROR: record differs (expected / seen)");
          $display("  status %0d / %0d, basis %0d / %0d, raw %0d / %0d", expected.status,
                   rd_rec.status, expected.basis, rd_rec.basis, expected.raw_parity,
                   rd_rec.raw_parity);
          $display("  events X   %h / %h", expected.events_x, rd_rec.events_x);
          $display("  events Z   %h / %h", expected.events_z, rd_rec.events_z);
          $display("  weights X  %h / %h", expected.time_code_x, rd_rec.time_code_x);
          $display("  weights Z  %h / %h", expected.time_code_z, rd_rec.time_code_z);
          $display("  data leak  %h / %h", expected.data_leak, rd_rec.data_leak);
          $display("  data erase %h / %h", expected.data_erase, rd_rec.data_erase);
          errors++;
        end
      end
    end
  end

  task automatic read_expected(string path);
    int    handle;
    string line;
    string kind;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1, "missing expected file");
    end
    while ($fgets(
        line, handle
    ) > 0) begin
      void'($sscanf(line, "%s", kind));
      if (kind == "rec") begin
        queue_rec_t                       expected;
        int unsigned                      round;
        int unsigned                      status;
        int unsigned                      basis;
        int unsigned                      raw;
        logic        [       MAX_ANC-1:0] events_x;
        logic        [       MAX_ANC-1:0] events_z;
        logic        [MAX_ANC*CODE_W-1:0] weight_x;
        logic        [MAX_ANC*CODE_W-1:0] weight_z;
        logic        [      MAX_DATA-1:0] leak;
        logic        [      MAX_DATA-1:0] erase;
        void'($sscanf(
            line,
            "rec %h %d %d %d %h %h %h %h %h %h",
            round,
            status,
            basis,
            raw,
            events_x,
            events_z,
            weight_x,
            weight_z,
            leak,
            erase
        ));
        expected             = '0;
        expected.status      = round_status_e'(status);
        expected.basis       = basis_e'(basis);
        expected.raw_parity  = raw[0];
        expected.events_x    = events_x;
        expected.events_z    = events_z;
        expected.time_code_x = weight_x;
        expected.time_code_z = weight_z;
        expected.data_leak   = leak;
        expected.data_erase  = erase;
        expected_q.push_back(expected);
      end else if (kind == "cnt") begin
        void'($sscanf(
            line,
            "cnt %d %d %d %d %d %d %d %d",
            expected_counts[0],
            expected_counts[1],
            expected_counts[2],
            expected_counts[3],
            expected_counts[4],
            expected_counts[5],
            expected_counts[6],
            expected_counts[7]
        ));
      end
    end
    $fclose(handle);
    $display("tb: %0d records expected", expected_q.size());
  endtask

  // Send every frame at its own cycle after enable, words back to back
  task automatic run_stimulus(string path, int unsigned enable_cycle);
    int          handle;
    string       line;
    string       command;
    int unsigned frames;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1, "missing stimulus file");
    end
    frames = 0;
    while ($fgets(
        line, handle
    ) > 0) begin
      void'($sscanf(line, "%s", command));
      if (command == "end") begin
        break;
      end else if (command == "frame") begin
        int unsigned send_cycle;
        int unsigned count;
        void'($sscanf(line, "frame %d %d", send_cycle, count));
        while (cycle < enable_cycle + send_cycle) begin
          @(negedge clk);
        end
        for (int k = 0; k < count; k++) begin
          int unsigned word;
          int unsigned last;
          logic        taken;
          void'($fgets(line, handle));
          void'($sscanf(line, "%h %d", word, last));
          s_tvalid = 1'b1;
          s_tdata  = word;
          s_tlast  = last[0];
          do begin
            taken = s_tready;
            @(negedge clk);
          end while (!taken);
        end
        s_tvalid = 1'b0;
        s_tlast  = 1'b0;
        frames++;
      end
    end
    $fclose(handle);
    $display("tb: %0d frames sent", frames);
  endtask

  initial begin
    string       stim_path;
    string       expect_path;
    string       line;
    int          handle;
    int unsigned d;
    int unsigned basis;
    int unsigned enable_cycle;
    int unsigned held;
    cycle          = 0;
    errors         = 0;
    last_end_cycle = 0;
    latency_min    = '1;
    latency_max    = 0;
    increments     = 0;
    depth_seen_r   = '0;
    foreach (counts[k]) counts[k] = 0;
    rst_n     = 1'b0;
    run       = 1'b0;
    start     = 1'b0;
    s_tvalid  = 1'b0;
    s_tdata   = '0;
    s_tlast   = 1'b0;
    rd_valid  = 1'b0;
    rd_offset = '0;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $display("FAIL: +stim= and +expect= are required");
      $fatal(1, "missing plusargs");
    end
    handle = $fopen(stim_path, "r");
    void'($fgets(line, handle));
    $fclose(handle);
    void'($sscanf(line, "cfg %d %d", d, basis));
    distance   = DIST_W'(d);
    init_basis = basis_e'(basis);
    read_expected(expect_path);

    // Leave reset, wait for the history clear, then enable
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    while (initializing) begin
      @(negedge clk);
    end
    @(negedge clk);
    run          = 1'b1;
    start        = 1'b1;
    enable_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    run_stimulus(stim_path, enable_cycle);
    repeat (ROUND_CYCLES) @(negedge clk);

    // Read every record back
    held = depth;
    if (held != expected_q.size()) begin
      $display("ERROR: depth %0d, expected %0d records", held, expected_q.size());
      errors++;
    end
    for (int offset = 0; offset < held; offset++) begin
      rd_valid  = 1'b1;
      rd_offset = QUEUE_ADDR_W'(offset);
      @(negedge clk);
    end
    rd_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (expected_q.size() != 0) begin
      $display("ERROR: %0d records never read", expected_q.size());
      errors++;
    end
    for (int k = 0; k < COUNTERS; k++) begin
      if (counts[k] != expected_counts[k]) begin
        $display("ERROR: counter %0d is %0d, expected %0d", k, counts[k], expected_counts[k]);
        errors++;
      end
    end
    $display("tb: from last word to queue depth %0d to %0d cycles over %0d records", latency_min,
             latency_max, increments);
    if (latency_max >= ROUND_CYCLES) begin
      $display("ERROR: a record took a whole round to reach the queue");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: tb_front, %0d records at d = %0d", held, d);
    end else begin
      $display("FAIL: tb_front, %0d errors", errors);
    end
    $finish;
  end

endmodule
