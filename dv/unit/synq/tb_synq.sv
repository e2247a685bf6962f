// Syndrome queue testbench

`timescale 1ns / 1ps

module tb_synq;
  import amb_pkg::*;

  localparam time CLOCK_PERIOD = 12.5ns;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 500_000;
  localparam int unsigned READ_LATENCY = 2;

  logic                           clk;
  logic                           rst_n;
  logic                           run;
  logic                           wr_valid;
  detect_out_t                    wr_x;
  detect_out_t                    wr_z;
  logic                           rd_valid;
  logic        [QUEUE_ADDR_W-1:0] rd_offset;
  logic                           rd_out_valid;
  queue_rec_t                     rd_rec;
  logic                           release_valid;
  logic        [     LAYER_W-1:0] release_count;
  logic        [     DEPTH_W-1:0] depth;
  logic                           newest_final;
  logic                           overflow;

  int unsigned                    cycle;
  int unsigned                    errors;
  int unsigned                    reads_seen;
  int unsigned                    overflows_seen;
  int unsigned                    checks;
  queue_rec_t                     expected_q     [$];
  logic        [READ_LATENCY-1:0] read_due;

  amb_synq u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_run          (run),
      .i_wr_valid     (wr_valid),
      .i_wr_x         (wr_x),
      .i_wr_z         (wr_z),
      .i_rd_valid     (rd_valid),
      .i_rd_offset    (rd_offset),
      .o_rd_valid     (rd_out_valid),
      .o_rd_rec       (rd_rec),
      .i_release      (release_valid),
      .i_release_count(release_count),
      .o_depth        (depth),
      .o_newest_final (newest_final),
      .o_overflow     (overflow)
  );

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

  // Expect read data exactly two cycles after each request
  always @(posedge clk) begin
    if (!rst_n || !run) begin
      read_due = '0;
    end else begin
      if (rd_out_valid != read_due[READ_LATENCY-1]) begin
        $display("ERROR: read data valid %0d, expected %0d, cycle %0d", rd_out_valid,
                 read_due[READ_LATENCY-1], cycle);
        errors++;
      end
      if (rd_out_valid) begin
        queue_rec_t expected;
        reads_seen++;
        if (expected_q.size() == 0) begin
          $display("ERROR: unexpected read data");
          errors++;
        end else begin
          expected = expected_q.pop_front();
          if (rd_rec !== expected) begin
            $display("ERROR: read %0d differs, status %0d/%0d events %h/%h (expected/seen)",
                     reads_seen, expected.status, rd_rec.status, expected.events_x,
                     rd_rec.events_x);
            errors++;
          end
        end
      end
      read_due = {read_due[READ_LATENCY-2:0], rd_valid};
    end
    if (rst_n && overflow) begin
      overflows_seen++;
    end
  end

  // Parse one record into the two detection outputs and the queue record it becomes
  task automatic parse_record(string text, output detect_out_t x, output detect_out_t z,
                              output queue_rec_t record);
    int unsigned                      status;
    int unsigned                      basis;
    int unsigned                      raw_x;
    int unsigned                      raw_z;
    logic        [       MAX_ANC-1:0] events_x;
    logic        [       MAX_ANC-1:0] events_z;
    logic        [MAX_ANC*CODE_W-1:0] weight_x;
    logic        [MAX_ANC*CODE_W-1:0] weight_z;
    logic        [      MAX_DATA-1:0] leak;
    logic        [      MAX_DATA-1:0] erase;
    void'($sscanf(
        text,
        "%d %d %d %d %h %h %h %h %h %h",
        status,
        basis,
        raw_x,
        raw_z,
        events_x,
        events_z,
        weight_x,
        weight_z,
        leak,
        erase
    ));
    x                  = '0;
    x.status           = round_status_e'(status);
    x.basis            = basis_e'(basis);
    x.raw_parity       = raw_x[0];
    x.events           = events_x;
    x.time_code        = weight_x;
    x.data_leak        = leak;
    x.data_erase       = erase;
    z                  = x;
    z.raw_parity       = raw_z[0];
    z.events           = events_z;
    z.time_code        = weight_z;
    record             = '0;
    record.status      = x.status;
    record.basis       = x.basis;
    record.raw_parity  = raw_x[0] | raw_z[0];
    record.events_x    = events_x;
    record.events_z    = events_z;
    record.time_code_x = weight_x;
    record.time_code_z = weight_z;
    record.data_leak   = leak;
    record.data_erase  = erase;
  endtask

  task automatic read_expected(string path);
    int    handle;
    string line;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1, "missing expected file");
    end
    while ($fgets(
        line, handle
    ) > 0) begin
      detect_out_t x;
      detect_out_t z;
      queue_rec_t  record;
      parse_record(line, x, z, record);
      expected_q.push_back(record);
    end
    $fclose(handle);
    $display("tb: %0d reads expected", expected_q.size());
  endtask

  // Drive one cycle of traffic
  task automatic traffic(string line);
    string       read_text;
    int unsigned released;
    int unsigned offset;
    int          used;
    string       rest;
    void'($sscanf(line, "c %s %d", read_text, released));
    rd_valid = (read_text != "-");
    if (rd_valid) begin
      void'($sscanf(read_text, "%d", offset));
      rd_offset = QUEUE_ADDR_W'(offset);
    end
    release_valid = (released != 0);
    release_count = LAYER_W'(released);

    // Take the record fields after the first three words
    used          = 0;
    rest          = "";
    for (int k = 0; k < line.len(); k++) begin
      if (line[k] == " ") begin
        used++;
        if (used == 3) begin
          rest = line.substr(k + 1, line.len() - 1);
          break;
        end
      end
    end
    wr_valid = (rest.len() > 1);
    if (wr_valid) begin
      queue_rec_t unused;
      parse_record(rest, wr_x, wr_z, unused);
    end
    @(negedge clk);
    rd_valid      = 1'b0;
    release_valid = 1'b0;
    wr_valid      = 1'b0;
  endtask

  // Run the stimulus file
  task automatic run_stimulus(string path);
    int    handle;
    string line;
    string command;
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
        "c":   traffic(line);
        "idle": begin
          int unsigned count;
          void'($sscanf(line, "idle %d", count));
          repeat (count) @(negedge clk);
        end
        "start": begin
          run = 1'b1;
          @(negedge clk);
        end
        "stop": begin
          run = 1'b0;
          @(negedge clk);
        end
        "reset": begin
          rst_n = 1'b0;
          repeat (RESET_CYCLES) @(negedge clk);
          rst_n = 1'b1;
          run   = 1'b0;
        end
        "depth": begin
          int unsigned expected_depth;
          string       final_text;
          void'($sscanf(line, "depth %d %s", expected_depth, final_text));
          checks++;
          if (depth != DEPTH_W'(expected_depth)) begin
            $display("ERROR: depth %0d, expected %0d, cycle %0d", depth, expected_depth, cycle);
            errors++;
          end
          if (final_text != "-" && newest_final != (final_text == "1")) begin
            $display("ERROR: newest FINAL %0d, expected %s, cycle %0d", newest_final, final_text,
                     cycle);
            errors++;
          end
        end
        "overflows": begin
          int unsigned expected_overflows;
          void'($sscanf(line, "overflows %d", expected_overflows));
          if (overflows_seen != expected_overflows) begin
            $display("ERROR: %0d overflows, expected %0d", overflows_seen, expected_overflows);
            errors++;
          end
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
    errors         = 0;
    reads_seen     = 0;
    overflows_seen = 0;
    checks         = 0;
    read_due       = '0;
    rst_n          = 1'b0;
    run            = 1'b0;
    wr_valid       = 1'b0;
    wr_x           = '0;
    wr_z           = '0;
    rd_valid       = 1'b0;
    rd_offset      = '0;
    release_valid  = 1'b0;
    release_count  = '0;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $display("FAIL: +stim= and +expect= are required");
      $fatal(1, "missing plusargs");
    end
    read_expected(expect_path);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (depth != '0 || rd_out_valid || overflow || newest_final) begin
      $display("ERROR: queue not empty after reset");
      errors++;
    end
    run_stimulus(stim_path);

    if (expected_q.size() != 0) begin
      $display("ERROR: %0d expected reads never came", expected_q.size());
      errors++;
    end
    if (errors == 0) begin
      $display("PASS: tb_synq, %0d reads, %0d depth checks, %0d overflows", reads_seen, checks,
               overflows_seen);
    end else begin
      $display("FAIL: tb_synq, %0d errors", errors);
    end
    $finish;
  end

endmodule
