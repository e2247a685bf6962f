// Graph store unit testbench

module tb_graph;
  import amb_pkg::*;

`ifndef GRAPH_TYPE
  `define GRAPH_TYPE 0
`endif

  localparam stab_type_e TYPE = stab_type_e'(`GRAPH_TYPE);
  localparam int unsigned BANKS = 4;
  localparam int unsigned PORTS = 2;
  localparam int unsigned BANK_WORDS = NODE_COUNT / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned GROUPS = ANC_SLOTS / BANKS;
  localparam int unsigned VALUE_W = 256;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned IDLE_CYCLES = 8;

  // Expected state of one node
  typedef struct {
    bit                                defect;
    logic [SLOT_COUNT-1:0][CODE_W-1:0] code;
    logic [CODE_W-1:0]                 code2;
    logic [SLOT_COUNT:0]               mask;
    bit                                need_zero;
    bit                                allow_zero;
  } node_expect_t;

  logic                                                         clk = 1'b0;
  logic                                                         rst_n = 1'b0;
  logic         [     DIST_W-1:0]                               distance = DIST_W'(3);
  logic         [    EPOCH_W-1:0]                               epoch = '0;
  logic                                                         flush = 1'b1;
  cal_rows_t                                                    weights = '0;
  logic                                                         clear_valid = 1'b0;
  logic         [BANK_ADDR_W-1:0]                               clear_word = '0;
  logic                                                         load_valid = 1'b0;
  logic                                                         load_ready;
  layer_load_t                                                  load;
  logic                                                         load_idle;
  logic         [      BANKS-1:0]                               node_valid;
  logic         [      BANKS-1:0][NODE_W-1:0]                   node_addr;
  logic         [      BANKS-1:0]                               node_defect;
  logic         [      BANKS-1:0]                               node_zero;
  logic         [      BANKS-1:0][ PORTS-1:0]                   acc_en = '0;
  logic         [      BANKS-1:0][ PORTS-1:0][ BANK_ADDR_W-1:0] acc_word = '0;
  logic         [      BANKS-1:0][ PORTS-1:0][NODE_ENTRY_W-1:0] acc_rdata;

  layer_load_t                                                  layers                [         $];
  node_expect_t                                                 expected              [NODE_COUNT];
  int                                                           reported              [NODE_COUNT];
  bit                                                           rep_defect            [NODE_COUNT];
  bit                                                           rep_zero              [NODE_COUNT];
  int                                                           errors = 0;
  int                                                           checks = 0;
  int                                                           cycles = 0;
  int                                                           zero_reports = 0;
  int                                                           zero_needed = 0;
  int                                                           table_only_zero = 0;

  amb_graph #(
      .TYPE(TYPE)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_distance   (distance),
      .i_epoch      (epoch),
      .i_flush      (flush),
      .i_weights    (weights),
      .i_clear_valid(clear_valid),
      .i_clear_word (clear_word),
      .i_scrub_valid(1'b0),
      .i_scrub_word ('0),
      .i_scrub_epoch('0),
      .i_load_valid (load_valid),
      .o_load_ready (load_ready),
      .i_load       (load),
      .o_load_idle  (load_idle),
      .o_node_valid (node_valid),
      .o_node_addr  (node_addr),
      .o_node_defect(node_defect),
      .o_node_zero  (node_zero),
      .i_acc_en     (acc_en),
      .i_acc_we     ('0),
      .i_acc_word   (acc_word),
      .i_acc_wdata  ('0),
      .o_acc_rdata  (acc_rdata)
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

  // Collect the node reports of the load
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int b = 0; b < BANKS; b++) begin
        if (node_valid[b]) begin
          int node;
          node             = int'(node_addr[b]);
          reported[node]   = reported[node] + 1;
          rep_defect[node] = node_defect[b];
          rep_zero[node]   = node_zero[b];
          if (node_zero[b]) zero_reports++;
          if (int'(node_addr[b][1:0]) != b) begin
            fail($sformatf("node %0d reported on bank %0d", node, b));
          end
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Write the default entry of the epoch over every word
  task automatic clear_pass();
    for (int w = 0; w < BANK_WORDS / 2; w++) begin
      clear_valid <= 1'b1;
      clear_word  <= BANK_ADDR_W'(w);
      @(posedge clk);
    end
    clear_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Offer the layers with random gaps, driving at the falling edge and sampling the handshake
  // just ahead of the rising one
  task automatic load_layers();
    int index;
    bit fire;
    index = 0;
    while (index < layers.size()) begin
      @(negedge clk);
      load_valid <= ($urandom_range(3) != 0);
      load       <= layers[index];
      #4;
      fire = load_valid && load_ready;
      @(posedge clk);
      if (fire) index++;
    end
    @(negedge clk);
    load_valid <= 1'b0;
    while (!load_idle) @(posedge clk);
    wait_cycles(IDLE_CYCLES);
  endtask

  // Read every node of the loaded layers and compare
  task automatic check_entries(int case_index, int layer_count);
    for (int l = 0; l < layer_count; l++) begin
      for (int g = 0; g < GROUPS; g++) begin
        @(negedge clk);
        for (int b = 0; b < BANKS; b++) begin
          acc_en[b][0]   <= 1'b1;
          acc_word[b][0] <= BANK_ADDR_W'(l * GROUPS + g);
        end
        @(negedge clk);
        acc_en <= '0;
        for (int b = 0; b < BANKS; b++) begin
          node_entry_t  entry;
          node_expect_t want;
          int           node;
          node  = l * ANC_SLOTS + g * BANKS + b;
          entry = acc_rdata[b][0];
          want  = expected[node];
          checks++;
          if (entry.epoch !== epoch || entry.defect !== want.defect || entry.count !== '0
              || entry.fused !== '0) begin
            fail($sformatf(
                 "case %0d node %0d/%0d: epoch %0d defect %0d, expected %0d %0d",
                 case_index,
                 l,
                 g * BANKS + b,
                 entry.epoch,
                 entry.defect,
                 epoch,
                 want.defect
                 ));
          end
          for (int s = 0; s < SLOT_COUNT; s++) begin
            if (want.mask[s] && entry.code[s] !== want.code[s]) begin
              fail($sformatf(
                   "case %0d node %0d/%0d slot %0d: code %0d, expected %0d",
                   case_index,
                   l,
                   g * BANKS + b,
                   s,
                   entry.code[s],
                   want.code[s]
                   ));
            end
          end
          if (want.mask[SLOT_COUNT] && entry.code2 !== want.code2) begin
            fail($sformatf(
                 "case %0d node %0d/%0d: second boundary code %0d, expected %0d",
                 case_index,
                 l,
                 g * BANKS + b,
                 entry.code2,
                 want.code2
                 ));
          end
        end
      end
    end
  endtask

  // Compare the reports with the zero rule
  task automatic check_reports(int case_index, int layer_count);
    for (int node = 0; node < layer_count * ANC_SLOTS; node++) begin
      node_expect_t want;
      want = expected[node];
      checks++;
      if (reported[node] > 1) begin
        fail($sformatf("case %0d node %0d reported %0d times", case_index, node, reported[node]));
      end
      if (want.defect && (reported[node] == 0 || !rep_defect[node])) begin
        fail($sformatf("case %0d node %0d: defect not reported", case_index, node));
      end
      if (reported[node] != 0 && rep_defect[node] != want.defect) begin
        fail($sformatf(
             "case %0d node %0d: defect reported %0d, expected %0d",
             case_index,
             node,
             rep_defect[node],
             want.defect
             ));
      end
      if (want.need_zero) begin
        zero_needed++;
        if (reported[node] == 0 || !rep_zero[node]) begin
          fail($sformatf(
               "case %0d node %0d/%0d: weight 0 not reported",
               case_index,
               node / ANC_SLOTS,
               node % ANC_SLOTS
               ));
        end
      end
      if (reported[node] != 0 && rep_zero[node] && !want.allow_zero) begin
        fail($sformatf(
             "case %0d node %0d/%0d: weight 0 reported without one",
             case_index,
             node / ANC_SLOTS,
             node % ANC_SLOTS
             ));
      end
    end
  endtask

  // Read one case, load it and check it
  task automatic run_case(int handle, int case_index);
    int                      case_distance;
    int                      layer_count;
    int                      node_count;
    int                      value;
    int                      slot_weight   [SLOT_COUNT+1];
    string                   keyword;
    string                   kind;
    logic      [VALUE_W-1:0] field         [           3];
    cal_rows_t               rows;

    void'($fscanf(handle, "%s %d %d %s", keyword, case_distance, layer_count, kind));
    rows = '0;
    for (int a = 0; a < MAX_ANC; a++) begin
      void'($fscanf(
          handle,
          "%s %d %d %d %d %d %d %d %d",
          keyword,
          slot_weight[0],
          slot_weight[1],
          slot_weight[2],
          slot_weight[3],
          slot_weight[4],
          slot_weight[5],
          slot_weight[6],
          slot_weight[7]
      ));
      for (int s = 0; s < SLOT_COUNT; s++) begin
        rows[a].slot[s] = WEIGHT_W'(slot_weight[s]);
      end
      rows[a].second = WEIGHT_W'(slot_weight[SLOT_COUNT]);
    end
    layers.delete();
    for (int l = 0; l < layer_count; l++) begin
      layer_load_t layer;
      void'($fscanf(handle, "%s %h %h %h", keyword, field[0], field[1], field[2]));
      layer.layer      = LAYER_W'(l);
      layer.events     = field[0][MAX_ANC-1:0];
      layer.time_code  = field[1][MAX_ANC*CODE_W-1:0];
      layer.space_code = field[2][MAX_DATA*CODE_W-1:0];
      layers.push_back(layer);
    end
    for (int node = 0; node < NODE_COUNT; node++) begin
      expected[node] = '{
          defect: 1'b0,
          code: {SLOT_COUNT{CODE_NORMAL}},
          code2: CODE_NORMAL,
          mask: '1,
          need_zero: 1'b0,
          allow_zero: 1'b0
      };
      reported[node] = 0;
      rep_defect[node] = 1'b0;
      rep_zero[node] = 1'b0;
    end
    void'($fscanf(handle, "%s %d", keyword, node_count));
    for (int n = 0; n < node_count; n++) begin
      int                 l;
      int                 a;
      int                 defect;
      int                 code   [SLOT_COUNT];
      int                 code2;
      int                 need;
      int                 allow;
      logic         [7:0] mask;
      node_expect_t       want;
      void'($fscanf(
          handle,
          "%s %d %d %d %d %d %d %d %d %d %d %d %h %d %d",
          keyword,
          l,
          a,
          defect,
          code[0],
          code[1],
          code[2],
          code[3],
          code[4],
          code[5],
          code[6],
          code2,
          mask,
          need,
          allow
      ));
      want.defect = defect[0];
      for (int s = 0; s < SLOT_COUNT; s++) want.code[s] = CODE_W'(code[s]);
      want.code2              = CODE_W'(code2);
      want.mask               = mask;
      want.need_zero          = need[0];
      want.allow_zero         = allow[0];
      expected[l*ANC_SLOTS+a] = want;
      if (need != 0 && defect == 0 && want.code == {SLOT_COUNT{CODE_NORMAL}}
          && want.code2 == CODE_NORMAL) begin
        table_only_zero++;
      end
    end

    $display("graph: case %0d, d=%0d, %0d layers, %s table", case_index, case_distance,
             layer_count, kind);

    // Start the case on a new distance, table and epoch
    flush    <= 1'b1;
    distance <= DIST_W'(case_distance);
    weights  <= rows;
    epoch    <= epoch + 1'b1;
    wait_cycles(3);
    clear_pass();
    flush <= 1'b0;
    @(posedge clk);

    load_layers();
    flush <= 1'b1;
    @(posedge clk);
    check_entries(case_index, layer_count);
    check_reports(case_index, layer_count);
  endtask

  initial begin
    string vectors;
    int    handle;
    int    count;
    string keyword;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      vectors = "graph_vectors.txt";
    end
    handle = $fopen(vectors, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", vectors);
      $fatal(1, "no vectors");
    end
    void'($fscanf(handle, "%s %d", keyword, count));
    $display("graph: type %0d, %0d cases from %s", TYPE, count, vectors);

    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    for (int k = 0; k < count; k++) begin
      run_case(handle, k);
    end
    $fclose(handle);

    $display(
        "graph: %0d zero reports, %0d nodes needing one, %0d of them zero by the table alone, %0d checks",
        zero_reports, zero_needed, table_only_zero, checks);
    checks++;
    if (zero_needed == 0 || table_only_zero == 0)
      fail("no node with a zero table weight was loaded");
    if (errors == 0) begin
      $display("PASS: graph store, %0d cases", count);
    end else begin
      $display("FAIL: graph store, %0d errors", errors);
    end
    $finish;
  end

endmodule
