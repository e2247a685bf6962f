// Detection testbench

`timescale 1ns / 1ps

module tb_detect;
  import amb_pkg::*;

  localparam time CLOCK_PERIOD = 12.5ns;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned INIT_LIMIT = 300;
  localparam int unsigned HOT_W = 9;
  localparam int unsigned TYPES = 2;
  localparam int unsigned LINE_W = 2048;

  logic                       clk;
  logic                       rst_n;
  logic                       run;
  logic                       start;
  logic          [DIST_W-1:0] distance;
  basis_e                     init_basis;
  logic          [ HOT_W-1:0] hot_threshold;
  logic                       rec_valid;
  round_rec_t                 rec;
  logic          [ TYPES-1:0] ready;
  logic          [ TYPES-1:0] out_valid;
  detect_out_t                out            [TYPES];
  logic          [ TYPES-1:0] hot_rise;
  logic          [ TYPES-1:0] init_done;

  int unsigned                cycle;
  int unsigned                errors;
  int unsigned                outputs_seen   [TYPES];
  int unsigned                rises_seen     [TYPES];
  int unsigned                rises_expected [TYPES];
  int unsigned                take_cycle;
  int unsigned                latency_normal;
  int unsigned                latency_final;
  round_status_e              taken_status;
  detect_out_t                expected_q     [TYPES] [$];

  for (genvar t = 0; t < TYPES; t++) begin : g_type
    amb_detect #(
        .TYPE(stab_type_e'(t))
    ) u_dut (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_run          (run),
        .i_start        (start),
        .i_distance     (distance),
        .i_init_basis   (init_basis),
        .i_hot_threshold(hot_threshold),
        .i_valid        (rec_valid),
        .o_ready        (ready[t]),
        .i_rec          (rec),
        .o_valid        (out_valid[t]),
        .o_out          (out[t]),
        .o_hot_rise     (hot_rise[t]),
        .o_init_done    (init_done[t])
    );
  end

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

  // Compare each output with the next expected one of its type
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid[0] != out_valid[1]) begin
        $display("ERROR: X and Z outputs not in the same cycle at %0d", cycle);
        errors++;
      end
      for (int t = 0; t < TYPES; t++) begin
        if (hot_rise[t]) begin
          rises_seen[t]++;
        end
        if (out_valid[t]) begin
          detect_out_t expected;
          outputs_seen[t]++;
          if (t == 0) begin
            if (taken_status == ROUND_FINAL) begin
              latency_final = cycle - take_cycle;
            end else begin
              latency_normal = cycle - take_cycle;
            end
          end
          if (expected_q[t].size() == 0) begin
            $display("ERROR: type %0d unexpected output", t);
            errors++;
          end else begin
            expected = expected_q[t].pop_front();
            if (out[t] !== expected) begin
              $display("ERROR: type %0d output %0d differs", t, outputs_seen[t]);
              $display("  status %0d/%0d basis %0d/%0d raw %0d/%0d (expected/seen)",
                       expected.status, out[t].status, expected.basis, out[t].basis,
                       expected.raw_parity, out[t].raw_parity);
              $display("  events   %h / %h", expected.events, out[t].events);
              $display("  weights  %h / %h", expected.time_code, out[t].time_code);
              $display("  hot      %h / %h", expected.hot, out[t].hot);
              $display("  leak     %h / %h", expected.data_leak, out[t].data_leak);
              $display("  erase    %h / %h", expected.data_erase, out[t].data_erase);
              errors++;
            end
          end
        end
      end
    end
  end

  // Read the expected outputs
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
      if (kind == "out") begin
        detect_out_t                      expected;
        int unsigned                      t;
        int unsigned                      status;
        int unsigned                      basis;
        int unsigned                      raw;
        logic        [       MAX_ANC-1:0] events;
        logic        [MAX_ANC*CODE_W-1:0] weights;
        logic        [       MAX_ANC-1:0] hot;
        logic        [      MAX_DATA-1:0] data_leak;
        logic        [      MAX_DATA-1:0] data_erase;
        void'($sscanf(
            line,
            "out %d %d %d %d %h %h %h %h %h",
            t,
            status,
            basis,
            raw,
            events,
            weights,
            hot,
            data_leak,
            data_erase
        ));
        expected            = '0;
        expected.status     = round_status_e'(status);
        expected.basis      = basis_e'(basis);
        expected.raw_parity = raw[0];
        expected.events     = events;
        expected.time_code  = weights;
        expected.hot        = hot;
        expected.data_leak  = data_leak;
        expected.data_erase = data_erase;
        expected_q[t].push_back(expected);
      end else if (kind == "rise") begin
        void'($sscanf(line, "rise %d %d", rises_expected[0], rises_expected[1]));
      end
    end
    $fclose(handle);
    $display("tb: %0d outputs expected per type", expected_q[0].size());
  endtask

  // Hand one record to both units once both are ready
  task automatic send_record(round_rec_t record, logic abandon, logic by_reset);
    repeat ($urandom_range(3)) @(negedge clk);
    while (!(ready[0] && ready[1])) begin
      @(negedge clk);
    end
    rec       = record;
    rec_valid = 1'b1;
    @(negedge clk);
    take_cycle   = cycle;
    taken_status = record.status;
    rec_valid    = 1'b0;
    rec          = 'x;
    if (abandon && by_reset) begin
      repeat (3) @(negedge clk);
      $display("tb: cycle %0d core reset with a record in flight", cycle);
      core_reset();
    end else if (abandon) begin
      repeat (2) @(negedge clk);
      $display("tb: cycle %0d disable with a record in flight", cycle);
      run = 1'b0;
      repeat (20) @(negedge clk);
    end
  endtask

  task automatic core_reset();
    int unsigned waited;
    @(negedge clk);
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n  = 1'b1;
    waited = 0;
    while (!(init_done[0] && init_done[1])) begin
      if (ready != '0) begin
        $display("ERROR: ready during the initialization pass");
        errors++;
      end
      @(negedge clk);
      waited++;
      if (waited > INIT_LIMIT) begin
        $display("FAIL: initialization pass did not end");
        $fatal(1, "init");
      end
    end
    $display("tb: initialization pass took %0d cycles", waited);
  endtask

  // Run the stimulus file
  task automatic run_stimulus(string path);
    int         handle;
    string      line;
    string      command;
    round_rec_t pending;
    logic       have_pending;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1, "missing stimulus file");
    end
    have_pending = 1'b0;
    while ($fgets(
        line, handle
    ) > 0) begin
      void'($sscanf(line, "%s", command));
      if (have_pending && command != "abandon" && command != "reset") begin
        send_record(pending, 1'b0, 1'b0);
        have_pending = 1'b0;
      end
      case (command)
        "cfg": begin
          int unsigned d;
          int unsigned basis;
          int unsigned threshold;
          void'($sscanf(line, "cfg %d %d %d", d, basis, threshold));
          @(negedge clk);
          distance      = DIST_W'(d);
          init_basis    = basis_e'(basis);
          hot_threshold = HOT_W'(threshold);
        end
        "start": begin
          @(negedge clk);
          while (!(ready[0] && ready[1])) begin
            @(negedge clk);
          end
          repeat (2) @(negedge clk);
          run   = 1'b1;
          start = 1'b1;
          @(negedge clk);
          start = 1'b0;
        end
        "stop": begin
          repeat (30) @(negedge clk);
          run = 1'b0;
          @(negedge clk);
        end
        "rec": begin
          logic        [   ROUND_W-1:0] round;
          int unsigned                  status;
          int unsigned                  basis;
          logic        [   MAX_ANC-1:0] synd_x;
          logic        [   MAX_ANC-1:0] synd_z;
          logic        [  MAX_DATA-1:0] data_bits;
          logic        [MAX_QUBITS-1:0] leak;
          logic        [MAX_QUBITS-1:0] erase;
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
          pending           = '0;
          pending.round     = round;
          pending.status    = round_status_e'(status);
          pending.basis     = basis_e'(basis);
          pending.synd_x    = synd_x;
          pending.synd_z    = synd_z;
          pending.data_bits = data_bits;
          pending.leak      = leak;
          pending.erase     = erase;
          have_pending      = 1'b1;
        end
        "abandon": begin
          send_record(pending, 1'b1, 1'b0);
          have_pending = 1'b0;
        end
        "reset": begin
          send_record(pending, 1'b1, 1'b1);
          have_pending = 1'b0;
        end
        "idle": begin
          int unsigned count;
          void'($sscanf(line, "idle %d", count));
          repeat (count) @(negedge clk);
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
    latency_normal = 0;
    latency_final  = 0;
    take_cycle     = 0;
    taken_status   = ROUND_NORMAL;
    foreach (outputs_seen[t]) outputs_seen[t] = 0;
    foreach (rises_seen[t]) rises_seen[t] = 0;
    foreach (rises_expected[t]) rises_expected[t] = 0;
    rst_n         = 1'b0;
    run           = 1'b0;
    start         = 1'b0;
    rec_valid     = 1'b0;
    rec           = '0;
    distance      = DIST_W'(MAX_DISTANCE);
    init_basis    = BASIS_Z;
    hot_threshold = HOT_W'(128);
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $display("FAIL: +stim= and +expect= are required");
      $fatal(1, "missing plusargs");
    end
    read_expected(expect_path);
    core_reset();
    run_stimulus(stim_path);

    // Compare the totals
    for (int t = 0; t < TYPES; t++) begin
      if (expected_q[t].size() != 0) begin
        $display("ERROR: type %0d, %0d expected outputs never came", t, expected_q[t].size());
        errors++;
      end
      if (rises_seen[t] != rises_expected[t]) begin
        $display("ERROR: type %0d, %0d hot rises expected, %0d seen", t, rises_expected[t],
                 rises_seen[t]);
        errors++;
      end
    end
    $display("tb: latency from record to output %0d cycles, %0d for FINAL", latency_normal,
             latency_final);
    if (errors == 0) begin
      $display("PASS: tb_detect, %0d outputs per type checked", outputs_seen[0]);
    end else begin
      $display("FAIL: tb_detect, %0d errors", errors);
    end
    $finish;
  end

endmodule
