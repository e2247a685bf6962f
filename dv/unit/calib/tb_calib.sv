// Calibration table testbench

module tb_calib;
  import amb_pkg::*;

  localparam realtime CLK_PERIOD = 12.5ns;
  localparam int unsigned DISTANCES = 5;
  localparam int unsigned MAX_TABLES = 64;
  localparam int unsigned READY_LIMIT = 64;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned CORR_RESET = 1;
  localparam cal_table_t RESET_TABLE = {
    {STAB_TYPES{WEIGHT_W'(CORR_RESET)}}, {(CAL_TABLE_W / WEIGHT_W - STAB_TYPES) {WEIGHT_RESET}}
  };

  // Unit ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  logic [DIST_W-1:0] distance = DIST_W'(MAX_DISTANCE);
  logic config_write = 1'b0;
  cal_table_t shadow;
  logic pending = 1'b0;
  logic commit = 1'b0;
  logic copy;
  logic [GEN_W-1:0] generation;
  logic [STAB_TYPES-1:0][WEIGHT_W-1:0] corr_weight;
  cal_rows_t rows_x;
  cal_rows_t rows_z;
  logic ready;

  // Vectors from the reference model
  int table_count;
  cal_table_t tables[MAX_TABLES];
  cal_rows_t expected_x[MAX_TABLES][DISTANCES];
  cal_rows_t expected_z[MAX_TABLES][DISTANCES];

  // Model of the unit
  int shadow_id = 0;
  int active_id = 0;
  logic [GEN_W-1:0] model_generation = '0;
  logic previous_enable = 1'b0;
  logic previous_ready = 1'b0;
  int busy_cycles = 0;

  // Bookkeeping
  int errors = 0;
  int checks = 0;
  int cycles = 0;
  int copies = 0;
  int restarts = 0;
  int expansions = 0;
  int row_checks = 0;
  int longest_busy = 0;
  int weight_checks = 0;
  int weights_seen[STAB_TYPES][16];
  int shortest_busy = READY_LIMIT;
  int distance_seen[DISTANCES];

  amb_calib u_calib (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (enable),
      .i_distance    (distance),
      .i_config_write(config_write),
      .i_shadow      (shadow),
      .i_pending     (pending),
      .i_commit      (commit),
      .o_copy        (copy),
      .o_generation  (generation),
      .o_corr_weight (corr_weight),
      .o_rows_x      (rows_x),
      .o_rows_z      (rows_z),
      .o_ready       (ready)
  );

  always #(CLK_PERIOD / 2) clk = ~clk;

  task automatic fail(string message);
    errors++;
    if (errors <= 40) begin
      $error("%s", message);
    end
  endtask

  task automatic expect_true(string what, bit condition);
    checks++;
    if (!condition) begin
      fail(what);
    end
  endtask

  function automatic int distance_index(logic [DIST_W-1:0] value);
    return (int'(value) - MIN_DISTANCE) / 2;
  endfunction

  // Compare the rows of one type, naming the first ancilla that differs
  task automatic compare_rows(string type_name, cal_rows_t seen, cal_rows_t expected);
    checks++;
    if (seen !== expected) begin
      for (int a = 0; a < MAX_ANC; a++) begin
        if (seen[a] !== expected[a]) begin
          fail($sformatf(
               "%s rows at d = %0d, table %0d: ancilla %0d is %h, model %h",
               type_name,
               distance,
               active_id,
               a,
               seen[a],
               expected[a]
               ));
          break;
        end
      end
    end
  endtask

  // Check the unit against the model in every cycle
  always @(posedge clk) begin
    bit expect_copy;
    bit restart;
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      active_id        = 0;
      model_generation = '0;
      previous_enable  = 1'b0;
      previous_ready   = 1'b0;
      busy_cycles      = 0;
      pending <= 1'b0;
    end else begin
      expect_copy = pending && (commit || !enable);
      restart     = expect_copy || config_write || (enable && !previous_enable);
      expect_true($sformatf(
                  "copy is %b with pending %b, commit %b, enable %b", copy, pending, commit, enable
                  ), copy === expect_copy);
      expect_true($sformatf("generation is %0d, model %0d", generation, model_generation),
                  generation === model_generation);

      // W_c of each graph follows the active table at once, without waiting for the expansion
      for (int t = 0; t < STAB_TYPES; t++) begin
        expect_true($sformatf(
                    "W_c of type %0d is %0d, table %0d holds %0d",
                    t,
                    corr_weight[t],
                    active_id,
                    tables[active_id].correlated[t]
                    ), corr_weight[t] === tables[active_id].correlated[t]);
        weights_seen[t][tables[active_id].correlated[t]]++;
      end
      weight_checks++;
      expect_true("ready known", !$isunknown(ready));
      if (restart) begin
        expect_true("ready low in the cycle of a copy, CONFIG write or enable", ready === 1'b0);
      end
      if (previous_ready && !restart) begin
        expect_true("ready fell without a copy, CONFIG write or enable", ready === 1'b1);
      end

      // Rows must hold the active table's expansion whenever ready is high
      if (ready === 1'b1) begin
        compare_rows("X", rows_x, expected_x[active_id][distance_index(distance)]);
        compare_rows("Z", rows_z, expected_z[active_id][distance_index(distance)]);
        row_checks++;
        distance_seen[distance_index(distance)]++;
        if (!previous_ready) begin
          expansions++;
          longest_busy  = (busy_cycles > longest_busy) ? busy_cycles : longest_busy;
          shortest_busy = (busy_cycles < shortest_busy) ? busy_cycles : shortest_busy;
        end
      end else if (!restart) begin
        expect_true($sformatf("ready low %0d cycles after its restart", busy_cycles),
                    busy_cycles < READY_LIMIT);
      end

      // Advance the model
      if (restart) begin
        restarts++;
        busy_cycles = 1;
      end else if (ready !== 1'b1) begin
        busy_cycles++;
      end
      if (expect_copy) begin
        copies++;
        active_id = shadow_id;
        model_generation++;
        pending <= 1'b0;
      end
      previous_enable = enable;
      previous_ready  = ready;
    end
  end

  // Stimulus, driven on the falling edge

  task automatic cycles_wait(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_ready();
    int waited = 0;
    @(negedge clk);
    while (ready !== 1'b1) begin
      waited++;
      if (waited > 4 * READY_LIMIT) begin
        fail("ready never rose");
        return;
      end
      @(negedge clk);
    end
  endtask

  // Write CONFIG. The distance takes its new value at the end of the write cycle.
  task automatic write_config(int d);
    @(negedge clk);
    config_write = 1'b1;
    @(negedge clk);
    config_write = 1'b0;
    distance     = DIST_W'(d);
  endtask

  // Put a table in the shadow copy and request it. Regs clears pending when the copy is taken.
  task automatic apply(int id);
    @(negedge clk);
    shadow    = tables[id];
    shadow_id = id;
    pending   = 1'b1;
  endtask

  // Change the shadow copy without a request, to show that the active copy holds
  task automatic scribble(int id);
    @(negedge clk);
    if (!pending) begin
      shadow    = tables[id];
      shadow_id = id;
    end
  endtask

  task automatic pulse_commit();
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  task automatic set_enable(bit value);
    @(negedge clk);
    enable = value;
  endtask

  function automatic int random_distance();
    return MIN_DISTANCE + 2 * $urandom_range(DISTANCES - 1);
  endfunction

  // Core reset, with the register file's outputs back at their reset values
  task automatic core_reset(int width);
    @(negedge clk);
    rst_n        = 1'b0;
    enable       = 1'b0;
    commit       = 1'b0;
    config_write = 1'b0;
    distance     = DIST_W'(MAX_DISTANCE);
    shadow       = RESET_TABLE;
    shadow_id    = 0;
    cycles_wait(width);
    rst_n = 1'b1;
  endtask

  // Tests

  // Every table at every distance while disabled, with the CONFIG write placed around the copy
  task automatic test_disabled();
    int order;
    $display("disabled: every table at every distance");
    for (int id = 1; id < table_count; id++) begin
      for (int k = 0; k < DISTANCES; k++) begin
        int d;
        d     = MIN_DISTANCE + 2 * ((id + k) % DISTANCES);
        order = $urandom_range(3);
        case (order)
          0: begin
            write_config(d);
            apply(id);
          end
          1: begin
            apply(id);
            cycles_wait($urandom_range(40));
            write_config(d);
          end
          2: begin
            write_config(d);
            wait_ready();
            apply(id);
          end
          default: begin
            @(negedge clk);
            config_write = 1'b1;
            shadow       = tables[id];
            shadow_id    = id;
            pending      = 1'b1;
            @(negedge clk);
            config_write = 1'b0;
            distance     = DIST_W'(d);
          end
        endcase
        wait_ready();
        scribble($urandom_range(table_count - 1));
        cycles_wait($urandom_range(3));
      end
    end
  endtask

  // CONFIG writes in every cycle of an expansion restart it with the new distance
  task automatic test_restart();
    $display("restart: CONFIG writes during the expansion");
    for (int offset = 0; offset < 40; offset++) begin
      apply($urandom_range(1, table_count - 1));
      write_config(random_distance());
      cycles_wait(offset);
      write_config(random_distance());
      if (offset % 3 == 0) begin
        cycles_wait($urandom_range(5));
        write_config(random_distance());
      end
      wait_ready();
    end

    // Back-to-back copies while disabled
    for (int round = 0; round < 20; round++) begin
      apply($urandom_range(table_count - 1));
      cycles_wait($urandom_range(40));
    end
    wait_ready();
  endtask

  // While enabled a copy waits for a commit, and disable takes a pending copy at once
  task automatic test_enabled();
    $display("enabled: copies at commits, at disable and at enable");
    write_config(11);
    wait_ready();
    set_enable(1'b1);
    wait_ready();

    // Commits without a pending copy change nothing
    for (int round = 0; round < 10; round++) begin
      pulse_commit();
      cycles_wait($urandom_range(4));
    end

    // Pending copies taken at commits, some in the middle of an expansion
    for (int round = 0; round < 30; round++) begin
      apply($urandom_range(table_count - 1));
      cycles_wait($urandom_range(60));
      expect_true("copy waits for a commit while enabled", pending === 1'b1);
      pulse_commit();
      if (round % 4 == 0) begin
        apply($urandom_range(table_count - 1));
        cycles_wait($urandom_range(30));
        pulse_commit();
      end
      wait_ready();
      scribble($urandom_range(table_count - 1));
    end

    // A commit held over several cycles takes one copy
    apply($urandom_range(1, table_count - 1));
    @(negedge clk);
    commit = 1'b1;
    cycles_wait(3);
    commit = 1'b0;
    wait_ready();

    // Disable takes a pending copy at once
    for (int round = 0; round < 8; round++) begin
      apply($urandom_range(table_count - 1));
      cycles_wait($urandom_range(20));
      set_enable(1'b0);
      @(negedge clk);
      expect_true("pending copy taken at disable", pending === 1'b0);
      write_config(random_distance());
      wait_ready();
      set_enable(1'b1);
      if (round % 2 == 0) begin
        wait_ready();
      end
    end

    // Enable rises during an expansion and on its own
    set_enable(1'b0);
    for (int round = 0; round < 8; round++) begin
      write_config(random_distance());
      cycles_wait($urandom_range(40));
      set_enable(1'b1);
      wait_ready();
      set_enable(1'b0);
      cycles_wait($urandom_range(3));
    end
  endtask

  // Core reset in the middle of an expansion, with a copy pending, and a copy in the first cycle
  task automatic test_reset();
    $display("reset: core reset during an expansion");
    for (int round = 0; round < 12; round++) begin
      apply($urandom_range(1, table_count - 1));
      write_config(random_distance());
      if (round % 2 == 1) begin
        set_enable(1'b1);
        apply($urandom_range(1, table_count - 1));
      end
      cycles_wait($urandom_range(36));
      core_reset(4 + $urandom_range(4));
      if (round % 3 == 0) begin
        expect_true("ready low as the reset ends", ready === 1'b0);
        shadow    = tables[round+1];
        shadow_id = round + 1;
        pending   = 1'b1;
      end
      wait_ready();
      expect_true("generation after the reset and its copies",
                  generation == GEN_W'((round % 3 == 0) ? 1 : 0));
    end
  endtask

  // Read the vectors
  task automatic read_vectors(string path);
    int    handle;
    int    count;
    string word;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1, "no vectors");
    end
    count = $fscanf(handle, "%s %d\n", word, table_count);
    if (count != 2 || word != "tables" || table_count < 4 || table_count > MAX_TABLES) begin
      $display("FAIL: bad vector header in %s", path);
      $fatal(1, "bad vectors");
    end
    for (int id = 0; id < table_count; id++) begin
      count = $fscanf(handle, "%h", tables[id]);
      for (int k = 0; k < DISTANCES; k++) begin
        count += $fscanf(handle, "%h %h", expected_x[id][k], expected_z[id][k]);
      end
      if (count != 1 + 2 * DISTANCES) begin
        $display("FAIL: table %0d unread in %s", id, path);
        $fatal(1, "bad vectors");
      end
    end
    $fclose(handle);
    $display("calib: %0d tables with their expansions at %0d distances", table_count, DISTANCES);
  endtask

  initial begin
    string path;
    string test_name;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: +vectors= is required");
      $fatal(1, "no vectors");
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    read_vectors(path);
    expect_true("the first table is the reset table", tables[0] === RESET_TABLE);
    shadow = RESET_TABLE;

    // Reset, then the expansion of the reset table at d = 11
    cycles_wait(4);
    rst_n = 1'b1;
    wait_ready();
    expect_true("generation 0 after reset", generation == '0);

    if (test_name == "disabled" || test_name == "all") begin
      test_disabled();
    end
    if (test_name == "restart" || test_name == "all") begin
      test_restart();
    end
    if (test_name == "enabled" || test_name == "all") begin
      test_enabled();
    end
    if (test_name == "reset" || test_name == "all") begin
      test_reset();
    end
    cycles_wait(4);

    $display("calib: %0d checks, %0d row checks, %0d copies, %0d restarts, %0d expansions", checks,
             row_checks, copies, restarts, expansions);
    $display("calib: W_c checked in %0d cycles, 0 and 15 seen for X %0d and %0d, for Z %0d and %0d",
             weight_checks, weights_seen[0][0], weights_seen[0][15], weights_seen[1][0],
             weights_seen[1][15]);
    $display("calib: ready low for %0d to %0d cycles after the restart cycle", shortest_busy,
             longest_busy);
    $display("calib: row checks by distance 3/5/7/9/11: %0d %0d %0d %0d %0d", distance_seen[0],
             distance_seen[1], distance_seen[2], distance_seen[3], distance_seen[4]);
    if (test_name == "disabled" || test_name == "all") begin
      for (int k = 0; k < DISTANCES; k++) begin
        expect_true($sformatf("rows checked at d = %0d", MIN_DISTANCE + 2 * k),
                    distance_seen[k] > 0);
      end
    end
    if (errors == 0 && expansions >= 10 && copies > 0) begin
      $display("PASS: calib %s", test_name);
    end else begin
      $display("FAIL: calib %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
