// Mark list and mark write testbench

module tb_mark;
  import amb_pkg::*;

`ifndef MARK_TYPE
  `define MARK_TYPE 0
`endif

  localparam stab_type_e TYPE = stab_type_e'(`MARK_TYPE);
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned PORTS = 2;
  localparam int unsigned BANK_WORDS = NODE_COUNT / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned CLEAR_STEPS = BANK_WORDS / 2;
  localparam int unsigned MARK_BITS = SPACE_SLOTS + 2;
  localparam int unsigned LAND_TIMEOUT = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic                                                            clk = 1'b0;
  logic                                                            rst_n = 1'b0;
  logic         [     DIST_W-1:0]                                  distance = DIST_W'(3);
  logic         [    EPOCH_W-1:0]                                  epoch = '0;
  logic                                                            flush = 1'b0;
  logic                                                            clear_valid = 1'b0;
  logic         [BANK_ADDR_W-1:0]                                  clear_word = '0;
  logic                                                            launch = 1'b0;
  logic                                                            enable = 1'b0;
  logic         [    LAYER_W-1:0]                                  layers = '0;
  logic                                                            bottom_open = 1'b0;
  logic                                                            mark_valid = 1'b0;
  mark_t                                                           mark = '0;
  logic                                                            marks_end = 1'b0;
  logic                                                            apply = 1'b0;
  logic                                                            landed;
  mark_status_t                                                    status;

  // Node store ports of the marks and of the testbench
  logic         [      BANKS-1:0][    PORTS-1:0]                   mark_en;
  logic         [      BANKS-1:0][    PORTS-1:0]                   mark_we;
  logic         [      BANKS-1:0][    PORTS-1:0][ BANK_ADDR_W-1:0] mark_word;
  logic         [      BANKS-1:0][    PORTS-1:0][NODE_ENTRY_W-1:0] mark_wdata;
  logic         [      BANKS-1:0][    PORTS-1:0]                   tb_en = '0;
  logic         [      BANKS-1:0][    PORTS-1:0]                   tb_we = '0;
  logic         [      BANKS-1:0][    PORTS-1:0][ BANK_ADDR_W-1:0] tb_word = '0;
  logic         [      BANKS-1:0][    PORTS-1:0][NODE_ENTRY_W-1:0] tb_wdata = '0;
  logic         [      BANKS-1:0][    PORTS-1:0]                   acc_en;
  logic         [      BANKS-1:0][    PORTS-1:0]                   acc_we;
  logic         [      BANKS-1:0][    PORTS-1:0][ BANK_ADDR_W-1:0] acc_word;
  logic         [      BANKS-1:0][    PORTS-1:0][NODE_ENTRY_W-1:0] acc_wdata;
  logic         [      BANKS-1:0][    PORTS-1:0][NODE_ENTRY_W-1:0] acc_rdata;
  logic         [      BANKS-1:0]                                  written_valid;
  logic         [      BANKS-1:0][   NODE_W-1:0]                   written_node;

  // Expected state of the window
  logic         [ NODE_COUNT-1:0][MARK_BITS-1:0]                   expect_bits;
  logic         [ NODE_COUNT-1:0]                                  preloaded;
  node_entry_t  [ NODE_COUNT-1:0]                                  preload_entry;
  logic                                                            checking = 1'b0;
  logic                                                            subset = 1'b0;
  logic                                                            end_sent = 1'b0;
  logic                                                            pass_now = 1'b0;

  int                                                              errors = 0;
  int                                                              checks = 0;
  int                                                              cycles = 0;

  amb_graph #(
      .TYPE(TYPE)
  ) u_graph (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_distance   (distance),
      .i_epoch      (epoch),
      .i_pass       (pass_now),
      .i_flush      (flush),
      .i_weights    ('0),
      .i_clear_valid(clear_valid),
      .i_clear_word (clear_word),
      .i_scrub_valid(1'b0),
      .i_scrub_word ('0),
      .i_scrub_epoch('0),
      .i_load_valid (1'b0),
      .o_load_ready (),
      .i_load       ('0),
      .o_load_idle  (),
      .o_node_valid (),
      .o_node_addr  (),
      .o_node_defect(),
      .o_node_zero  (),
      .i_acc_en     (acc_en),
      .i_acc_we     (acc_we),
      .i_acc_word   (acc_word),
      .i_acc_wdata  (acc_wdata),
      .o_acc_rdata  (acc_rdata)
  );

  amb_mark #(
      .TYPE(TYPE)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_distance   (distance),
      .i_launch     (launch),
      .i_enable     (enable),
      .i_layers     (layers),
      .i_bottom_open(bottom_open),
      .i_mark_valid (mark_valid),
      .i_mark       (mark),
      .i_marks_end  (marks_end),
      .i_apply      (apply),
      .o_landed     (landed),
      .o_status     (status),
      .o_acc_en     (mark_en),
      .o_acc_we     (mark_we),
      .o_acc_word   (mark_word),
      .o_acc_wdata  (mark_wdata),
      .i_acc_rdata  (acc_rdata),
      .o_node_valid (written_valid),
      .o_node_addr  (written_node)
  );

  // Share the ports as the decoder does
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        acc_en[b][p]    = tb_en[b][p] || mark_en[b][p];
        acc_we[b][p]    = mark_en[b][p] ? mark_we[b][p] : tb_we[b][p];
        acc_word[b][p]  = mark_en[b][p] ? mark_word[b][p] : tb_word[b][p];
        acc_wdata[b][p] = mark_en[b][p] ? mark_wdata[b][p] : tb_wdata[b][p];
      end
    end
  end

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // Check every port and every written node against the window
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (tb_en[b][p] && mark_en[b][p]) begin
            errors++;
            $error("bank %0d port %0d driven by the testbench and the marks", b, p);
          end
        end
        if (checking && written_valid[b]) begin
          checks++;
          if (expect_bits[written_node[b]] == '0) begin
            errors++;
            $error("mark written to node %0d, which no mark touches", written_node[b]);
          end
        end
      end
      if (checking && (|mark_en) && !apply) begin
        errors++;
        $error("node store accessed by the marks before the growth ended");
      end
      if (checking && landed && !end_sent) begin
        errors++;
        $error("marks landed before the end of the marks");
      end
    end
  end

  function automatic node_entry_t default_entry(logic [EPOCH_W-1:0] tag);
    node_entry_t entry;
    entry       = '0;
    entry.epoch = tag;
    entry.code  = {SLOT_COUNT{CODE_NORMAL}};
    entry.code2 = CODE_NORMAL;
    return entry;
  endfunction

  task automatic clear_store();
    @(negedge clk);
    epoch       = '0;
    clear_valid = 1'b1;
    for (int w = 0; w < CLEAR_STEPS; w++) begin
      clear_word = BANK_ADDR_W'(w);
      @(negedge clk);
    end
    clear_valid = 1'b0;
  endtask

  // Write one node as pass-1 growth would leave it
  task automatic write_node(int node, node_entry_t entry);
    int bank;
    bank = node % BANKS;
    @(negedge clk);
    tb_en[bank][0]    = 1'b1;
    tb_we[bank][0]    = 1'b1;
    tb_word[bank][0]  = BANK_ADDR_W'(node >> BANK_W);
    tb_wdata[bank][0] = entry;
    @(negedge clk);
    tb_en = '0;
    tb_we = '0;
  endtask

  // Read every word and compare it with the expected entry
  task automatic check_store(string label, output int marked);
    marked = 0;
    for (int w = 0; w < BANK_WORDS; w++) begin
      @(negedge clk);
      for (int b = 0; b < BANKS; b++) begin
        tb_en[b][0]   = 1'b1;
        tb_word[b][0] = BANK_ADDR_W'(w);
      end
      @(negedge clk);
      tb_en = '0;
      for (int b = 0; b < BANKS; b++) begin
        int                          node;
        node_entry_t                 seen;
        node_entry_t                 want;
        logic        [MARK_BITS-1:0] seen_bits;
        node                    = (w << BANK_W) | b;
        seen                    = acc_rdata[b][0];
        want                    = preloaded[node] ? preload_entry[node] : default_entry(epoch);
        seen_bits               = {seen.mark2, seen.mark};
        {want.mark2, want.mark} = expect_bits[node];
        if (preloaded[node] && want.pass != pass_now) begin
          want.count = '0;
          want.fused = '0;
        end
        checks++;
        if (seen_bits != '0) begin
          marked++;
        end
        if (subset) begin
          // An overflowed list stops, so only nodes of the first marks can be set
          if ((seen_bits & ~expect_bits[node]) != '0) begin
            errors++;
            $error("%s: node %0d has marks %b outside %b", label, node, seen_bits,
                   expect_bits[node]);
          end
          {want.mark2, want.mark} = seen_bits;
        end
        if (seen !== want) begin
          errors++;
          $error("%s: node %0d (layer %0d ancilla %0d) is %h, expected %h", label, node,
                 node >> ANC_W, node % ANC_SLOTS, seen, want);
        end
      end
    end
  endtask

  initial begin
    int                       handle;
    int                       fields;
    int                       windows;
    int                       d;
    int                       layer_count;
    int                       bottom;
    int                       enabled;
    int                       apply_delay;
    int                       end_gap;
    int                       abort;
    int                       mark_count;
    int                       entry_count;
    int                       expect_count;
    int                       node;
    int                       value;
    int                       overflow;
    int                       applied;
    int                       marked;
    int                       land_cycles;
    int                       stream_layer [$];
    int                       stream_qubit [$];
    int                       stream_gap   [$];
    logic  [NODE_ENTRY_W-1:0] raw;
    string                    keyword;
    string                    label;
    string                    vectors;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      vectors = "mark_vectors.txt";
    end
    handle = $fopen(vectors, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", vectors);
      $fatal(1, "no vectors");
    end
    $display("mark: type %0d, windows from %s", TYPE, vectors);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    clear_store();

    windows = 0;
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(
          handle,
          "window %d %d %d %d %d %d %d %d %d %d %s\n",
          d,
          layer_count,
          bottom,
          enabled,
          apply_delay,
          end_gap,
          abort,
          mark_count,
          entry_count,
          expect_count,
          label
      );
      if (fields != 11) begin
        break;
      end

      // Read the window
      stream_layer.delete();
      stream_qubit.delete();
      stream_gap.delete();
      expect_bits = '0;
      preloaded   = '0;
      for (int k = 0; k < mark_count; k++) begin
        int l;
        int q;
        int g;
        if ($fscanf(handle, "mark %d %d %d\n", l, q, g) != 3) begin
          $display("FAIL: %s: mark %0d malformed", label, k);
          $fatal(1, "bad vectors");
        end
        stream_layer.push_back(l);
        stream_qubit.push_back(q);
        stream_gap.push_back(g);
      end
      for (int k = 0; k < entry_count; k++) begin
        if ($fscanf(handle, "entry %d %h\n", node, raw) != 2) begin
          $display("FAIL: %s: entry %0d malformed", label, k);
          $fatal(1, "bad vectors");
        end
        preloaded[node]     = 1'b1;
        preload_entry[node] = raw;
      end
      for (int k = 0; k < expect_count; k++) begin
        if ($fscanf(handle, "expect %d %d\n", node, value) != 2) begin
          $display("FAIL: %s: expected node %0d malformed", label, k);
          $fatal(1, "bad vectors");
        end
        expect_bits[node] = MARK_BITS'(value);
      end
      if ($fscanf(handle, "status %d %d\n", overflow, applied) != 2) begin
        $display("FAIL: %s: status malformed", label);
        $fatal(1, "bad vectors");
      end

      // Open the window with a new tag, clearing the store before a tag comes round again
      if (epoch == EPOCH_W'((1 << EPOCH_W) - 1)) begin
        clear_store();
      end
      @(negedge clk);
      flush = 1'b1;
      @(negedge clk);
      flush       = 1'b0;
      epoch       = epoch + 1'b1;
      pass_now    = windows[0];
      distance    = DIST_W'(d);
      layers      = LAYER_W'(layer_count);
      bottom_open = bottom[0];
      enable      = enabled[0];
      launch      = 1'b1;
      @(negedge clk);
      launch = 1'b0;
      enable = 1'b0;
      subset = (overflow != 0);
      for (int n = 0; n < NODE_COUNT; n++) begin
        if (preloaded[n]) begin
          preload_entry[n].epoch = epoch;
        end
      end

      // Write the growth state, while the first marks already arrive
      checking = 1'b1;
      end_sent = 1'b0;
      fork
        begin
          for (int n = 0; n < NODE_COUNT; n++) begin
            if (preloaded[n]) begin
              write_node(n, preload_entry[n]);
            end
          end
          repeat (apply_delay) @(negedge clk);
          apply = 1'b1;
        end
        begin
          for (int k = 0; k < mark_count; k++) begin
            repeat (stream_gap[k]) @(negedge clk);
            mark_valid = 1'b1;
            mark       = '{layer: LAYER_W'(stream_layer[k]), qubit: DATA_W'(stream_qubit[k])};
            if (k == mark_count - 1 && end_gap == 0) begin
              marks_end = 1'b1;
              end_sent  = 1'b1;
            end
            @(negedge clk);
            mark_valid = 1'b0;
            marks_end  = 1'b0;
          end
          if (mark_count == 0 || end_gap != 0) begin
            repeat (end_gap) @(negedge clk);
            marks_end = 1'b1;
            end_sent  = 1'b1;
            @(negedge clk);
            marks_end = 1'b0;
          end
        end
      join_any

      // Abandon the window a few cycles into its writes
      if (abort != 0) begin
        wait (apply);
        repeat (abort) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        apply = 1'b0;
        checks++;
        if (landed || mark_en != '0) begin
          errors++;
          $error("%s: marks still landing after the window was abandoned", label);
        end
        wait fork;
        checking = 1'b0;
        windows++;
        $display("mark: window %0d %s abandoned", windows, label);
        continue;
      end
      wait fork;

      // Wait for the marks to land
      land_cycles = 0;
      while (!landed) begin
        @(negedge clk);
        land_cycles++;
        if (land_cycles > LAND_TIMEOUT) begin
          $display("FAIL: %s: marks not landed after %0d cycles", label, land_cycles);
          $fatal(1, "no landing");
        end
      end
      apply = 1'b0;
      checks++;
      if (status.overflow != overflow[0] || status.applied != applied[0]) begin
        errors++;
        $error("%s: status overflow %0d applied %0d, expected %0d %0d", label, status.overflow,
               status.applied, overflow, applied);
      end
      check_store(label, marked);
      checking = 1'b0;
      windows++;
      $display(
          "mark: window %0d %s, %0d marks, %0d of %0d nodes marked, landed %0d cycles after the last mark or apply, %0d errors",
          windows, label, mark_count, marked, expect_count, land_cycles, errors);
    end
    $fclose(handle);

    if (windows == 0) begin
      $display("FAIL: no window in %s", vectors);
      $fatal(1, "no windows");
    end
    if (errors != 0) begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
      $fatal(1, "mismatch");
    end
    $display("PASS: %0d checks over %0d windows", checks, windows);
    $finish;
  end

endmodule
