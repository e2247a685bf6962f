// Ingest testbench

`timescale 1ns / 1ps

module tb_ingest;
  import amb_pkg::*;

  localparam time CLOCK_PERIOD = 12.5ns;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned INIT_CYCLES = 40;
  localparam int unsigned LOST_DELAY = 4;
  localparam int unsigned STOP_DELAY = 60;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned LINE_W = 1024;

  typedef enum int unsigned {
    COUNT_OK,
    COUNT_CRC,
    COUNT_LENGTH,
    COUNT_HEADER,
    COUNT_DUPLICATE,
    COUNT_LATE,
    COUNT_TIMEOUT,
    COUNT_GAP,
    COUNT_LOST_LINK,
    COUNT_LOST_START,
    COUNT_FIRST_ROUND
  } counter_e;

  logic                       clk;
  logic                       rst_n;
  logic                       s_tvalid;
  logic                       s_tready;
  logic        [  WORD_W-1:0] s_tdata;
  logic                       s_tlast;
  logic                       run;
  logic                       start;
  logic                       enable;
  logic                       patch_lost;
  logic                       initializing;
  logic        [  DIST_W-1:0] distance;
  logic        [ CYCLE_W-1:0] round_timeout;
  logic        [        31:0] start_timeout;
  logic        [         7:0] link_limit;
  logic                       rec_valid;
  logic                       rec_ready;
  round_rec_t                 rec;
  logic        [COUNTERS-1:0] pulses;

  int unsigned                cycle;
  int unsigned                busy_cycles;
  int unsigned                busy_left;
  int unsigned                jitter_percent;
  int unsigned                counts         [COUNTERS];
  int unsigned                errors;
  int unsigned                records_seen;
  int unsigned                words_sent;
  round_rec_t                 expected_q     [       $];
  int unsigned                expected_counts[COUNTERS];

  amb_ingest u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_s_tvalid       (s_tvalid),
      .o_s_tready       (s_tready),
      .i_s_tdata        (s_tdata),
      .i_s_tlast        (s_tlast),
      .i_run            (run),
      .i_start          (start),
      .i_enable         (enable),
      .i_patch_lost     (patch_lost),
      .i_initializing   (initializing),
      .i_distance       (distance),
      .i_round_timeout  (round_timeout),
      .i_start_timeout  (start_timeout),
      .i_link_limit     (link_limit),
      .o_rec_valid      (rec_valid),
      .i_rec_ready      (rec_ready),
      .o_rec            (rec),
      .o_first_round    (pulses[COUNT_FIRST_ROUND]),
      .o_lost_link      (pulses[COUNT_LOST_LINK]),
      .o_lost_start     (pulses[COUNT_LOST_START]),
      .o_count_ok       (pulses[COUNT_OK]),
      .o_count_crc      (pulses[COUNT_CRC]),
      .o_count_length   (pulses[COUNT_LENGTH]),
      .o_count_header   (pulses[COUNT_HEADER]),
      .o_count_duplicate(pulses[COUNT_DUPLICATE]),
      .o_count_late     (pulses[COUNT_LATE]),
      .o_count_timeout  (pulses[COUNT_TIMEOUT]),
      .o_count_gap      (pulses[COUNT_GAP])
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Note the cycle in which the last word of a frame was taken, cycle n lying between edges n
  // and n + 1
  int unsigned edges;
  int unsigned last_end_cycle;

  always @(posedge clk) begin
    edges = edges + 1;
    if (s_tvalid && s_tready && s_tlast) begin
      last_end_cycle = edges - 1;
    end
  end

  // Stop a hung test
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("FAIL: watchdog after %0d cycles", cycle);
    $fatal(1, "watchdog");
  end

  // Model detection, busy for a fixed time after each record
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_left <= 0;
    end else if (rec_valid && rec_ready) begin
      busy_left <= busy_cycles;
    end else if (busy_left != 0) begin
      busy_left <= busy_left - 1;
    end
  end

  assign rec_ready = (busy_left == 0);

  // Compare each record handed to detection
  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      round_rec_t expected;
      records_seen++;
      if (expected_q.size() == 0) begin
        $display("ERROR: unexpected record round %0d status %0d", rec.round, rec.status);
        errors++;
      end else begin
        expected = expected_q.pop_front();
        if (rec !== expected) begin
          $display("ERROR: record %0d differs", records_seen);
          $display("  expected round %0d status %0d basis %0d", expected.round, expected.status,
                   expected.basis);
          $display("  seen     round %0d status %0d basis %0d", rec.round, rec.status, rec.basis);
          if (rec.synd_x !== expected.synd_x || rec.synd_z !== expected.synd_z) begin
            $display("  syndrome expected %h %h seen %h %h", expected.synd_x, expected.synd_z,
                     rec.synd_x, rec.synd_z);
          end
          if (rec.data_bits !== expected.data_bits) begin
            $display("  data expected %h seen %h", expected.data_bits, rec.data_bits);
          end
          if (rec.leak !== expected.leak || rec.erase !== expected.erase) begin
            $display("  flags differ");
          end
          errors++;
        end
      end
    end
  end

  // Count event pulses
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (pulses[k]) begin
          counts[k]++;
        end
      end
    end
  end

  // Raise patch lost as the monitor would
  always @(posedge clk) begin
    if (rst_n && (pulses[COUNT_LOST_LINK] || pulses[COUNT_LOST_START])) begin
      fork
        begin
          repeat (LOST_DELAY) @(negedge clk);
          patch_lost = 1'b1;
          run        = 1'b0;
        end
      join_none
    end
  end

  // Check that the stream is held in reset and during initialization
  logic held_r;

  always @(posedge clk) begin
    held_r <= !rst_n || initializing;
    if (held_r && (!rst_n || initializing) && s_tready) begin
      $display("ERROR: stream ready in reset or initialization at cycle %0d", cycle);
      errors++;
    end
  end

  // Check that the stream is held while an erased record is inserted
  logic tready_seen_r;

  always @(posedge clk) begin
    if (rst_n && (pulses[COUNT_GAP] || pulses[COUNT_TIMEOUT]) && tready_seen_r) begin
      $display("ERROR: stream ready while an erased record was inserted, cycle %0d", cycle);
      errors++;
    end
    tready_seen_r <= s_tready;
  end

  // Read the expected records and counters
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
      round_rec_t                   record;
      int unsigned                  status;
      int unsigned                  basis;
      logic        [   MAX_ANC-1:0] synd_x;
      logic        [   MAX_ANC-1:0] synd_z;
      logic        [  MAX_DATA-1:0] data_bits;
      logic        [MAX_QUBITS-1:0] leak;
      logic        [MAX_QUBITS-1:0] erase;
      logic        [   ROUND_W-1:0] round;
      void'($sscanf(line, "%s", kind));
      if (kind == "rec") begin
        void'($sscanf(
            line,
            "rec %h %d %d %h %h %h %h %h",
            round,
            status,
            basis,
            synd_x,
            synd_z,
            data_bits,
            leak,
            erase
        ));
        record           = '0;
        record.round     = round;
        record.status    = round_status_e'(status);
        record.basis     = basis_e'(basis);
        record.synd_x    = synd_x;
        record.synd_z    = synd_z;
        record.data_bits = data_bits;
        record.leak      = leak;
        record.erase     = erase;
        expected_q.push_back(record);
      end else if (kind == "cnt") begin
        void'($sscanf(
            line,
            "cnt %d %d %d %d %d %d %d %d %d %d %d",
            expected_counts[0],
            expected_counts[1],
            expected_counts[2],
            expected_counts[3],
            expected_counts[4],
            expected_counts[5],
            expected_counts[6],
            expected_counts[7],
            expected_counts[8],
            expected_counts[9],
            expected_counts[10]
        ));
      end
    end
    $fclose(handle);
    $display("tb: %0d records expected", expected_q.size());
  endtask

  // Hold a word until it is taken, driving on the falling edge
  task automatic offer_word(logic [WORD_W-1:0] data, logic last);
    logic taken;
    s_tvalid = 1'b1;
    s_tdata  = data;
    s_tlast  = last;
    do begin
      taken = s_tready;
      @(negedge clk);
    end while (!taken);
    s_tvalid = 1'b0;
    s_tdata  = '0;
    s_tlast  = 1'b0;
    words_sent++;
  endtask

  // Send one word, with random idle cycles before it
  task automatic send_word(logic [WORD_W-1:0] data, logic last);
    while ($urandom_range(
        99
    ) < jitter_percent) begin
      @(negedge clk);
    end
    offer_word(data, last);
  endtask

  // Offer the last word of a frame a set number of cycles after the timer expiry
  task automatic send_aligned(int handle, int offset, int unsigned count, int unsigned periods);
    string       line;
    int unsigned data       [$];
    int unsigned last       [$];
    int unsigned first_edge;
    for (int k = 0; k < count; k++) begin
      int unsigned word;
      int unsigned flag;
      void'($fgets(line, handle));
      void'($sscanf(line, "word %h %d", word, flag));
      data.push_back(word);
      last.push_back(flag);
    end
    repeat (4) @(negedge clk);
    first_edge = last_end_cycle + periods * round_timeout + offset - (count - 1);
    if (edges >= first_edge) begin
      $display("FAIL: aligned frame cannot start at edge %0d, now %0d", first_edge, edges);
      $fatal(1, "bad alignment");
    end
    while (edges < first_edge) begin
      @(negedge clk);
    end
    $display(
        "tb: cycle %0d aligned frame, last word offered in cycle %0d, previous frame ended in %0d",
        edges, first_edge + count - 1, last_end_cycle);
    for (int k = 0; k < count; k++) begin
      offer_word(data[k], last[k][0]);
    end
  endtask

  task automatic core_reset();
    @(negedge clk);
    s_tvalid     = 1'b0;
    s_tlast      = 1'b0;
    rst_n        = 1'b0;
    run          = 1'b0;
    enable       = 1'b0;
    patch_lost   = 1'b0;
    initializing = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (INIT_CYCLES) @(negedge clk);
    initializing = 1'b0;
    @(negedge clk);
  endtask

  // Run the stimulus file
  task automatic run_stimulus(string path);
    int          handle;
    string       line;
    string       command;
    int unsigned value;
    int unsigned data;
    int unsigned last;
    int unsigned arguments[4];
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1, "missing stimulus file");
    end
    while ($fgets(
        line, handle
    ) > 0) begin
      void'($sscanf(line, "%s", command));
      case (command)
        "cfg": begin
          void'($sscanf(
              line, "cfg %d %d %d %d", arguments[0], arguments[1], arguments[2], arguments[3]
          ));
          @(negedge clk);
          distance      = DIST_W'(arguments[0]);
          round_timeout = CYCLE_W'(arguments[1]);
          start_timeout = arguments[2];
          link_limit    = 8'(arguments[3]);
        end
        "busy": begin
          void'($sscanf(line, "busy %d", value));
          busy_cycles = value;
        end
        "jitter": begin
          void'($sscanf(line, "jitter %d", value));
          jitter_percent = value;
        end
        "word": begin
          void'($sscanf(line, "word %h %d", data, last));
          send_word(data, last[0]);
        end
        "aligned": begin
          int          offset;
          int unsigned periods;
          void'($sscanf(line, "aligned %d %d %d", offset, value, periods));
          send_aligned(handle, offset, value, periods);
        end
        "idle": begin
          void'($sscanf(line, "idle %d", value));
          repeat (value) @(negedge clk);
        end
        "start": begin
          @(negedge clk);
          $display("tb: cycle %0d enable", cycle);
          enable     = 1'b1;
          patch_lost = 1'b0;
          run        = 1'b1;
          start      = 1'b1;
          @(negedge clk);
          start = 1'b0;
        end
        "stop": begin
          repeat (STOP_DELAY) @(negedge clk);
          $display("tb: cycle %0d disable", cycle);
          enable     = 1'b0;
          patch_lost = 1'b0;
          run        = 1'b0;
          @(negedge clk);
        end
        "reset": begin
          $display("tb: cycle %0d core reset", cycle);
          core_reset();
        end
        "end": break;
        default: begin
          $display("FAIL: unknown command %s", command);
          $fatal(1, "bad stimulus");
        end
      endcase
    end
    $fclose(handle);
  endtask

  initial begin
    string stim_path;
    string expect_path;
    cycle          = 0;
    edges          = 0;
    last_end_cycle = 0;
    errors         = 0;
    records_seen   = 0;
    words_sent     = 0;
    busy_cycles    = 0;
    jitter_percent = 0;
    foreach (counts[k]) counts[k] = 0;
    rst_n         = 1'b0;
    run           = 1'b0;
    start         = 1'b0;
    enable        = 1'b0;
    patch_lost    = 1'b0;
    initializing  = 1'b1;
    s_tvalid      = 1'b0;
    s_tlast       = 1'b0;
    distance      = DIST_W'(MAX_DISTANCE);
    round_timeout = CYCLE_W'(240);
    start_timeout = 80000;
    link_limit    = 8;
    s_tdata       = '0;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $display("FAIL: +stim= and +expect= are required");
      $fatal(1, "missing plusargs");
    end
    read_expected(expect_path);
    core_reset();
    run_stimulus(stim_path);

    // Compare the totals
    $display("tb: %0d words sent, %0d records seen", words_sent, records_seen);
    if (expected_q.size() != 0) begin
      $display("ERROR: %0d expected records never came, next round %0d status %0d",
               expected_q.size(), expected_q[0].round, expected_q[0].status);
      errors++;
    end
    for (int k = 0; k < COUNTERS; k++) begin
      counter_e name;
      name = counter_e'(k);
      if (counts[k] != expected_counts[k]) begin
        $display("ERROR: counter %s expected %0d seen %0d", name.name(), expected_counts[k],
                 counts[k]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS: tb_ingest, %0d records and %0d counters checked", records_seen, COUNTERS);
    end else begin
      $display("FAIL: tb_ingest, %0d errors", errors);
    end
    $finish;
  end

endmodule
