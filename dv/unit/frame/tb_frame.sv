// Frame tracker unit testbench

module tb_frame;
  import amb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned WAIT_LIMIT = 50_000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SETTLE_CYCLES = 30;
  localparam int unsigned FULL_WAIT_CYCLES = 60;
  localparam int COMMIT_GAP = 8;
  localparam int unsigned TYPES = 2;
  localparam int unsigned STATUSES = 4;
  localparam int unsigned CORR_W = $bits(correction_t);

  typedef struct {
    int                  mask;
    int                  outcome;
    logic [FF_TAG_W-1:0] tag;
    int                  index;
  } expect_t;

  typedef struct {
    logic [ROUND_W-1:0]  round;
    basis_e              basis;
    logic                raw;
    logic [FF_TAG_W-1:0] tag;
    int                  index;
  } request_t;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       run = 1'b0;
  logic                       start = 1'b0;
  logic                       enable = 1'b0;
  logic                       patch_lost = 1'b0;
  logic        [  DIST_W-1:0] distance = DIST_W'(3);
  logic        [   TYPES-1:0] corr_valid = '0;
  correction_t                corr                      [   TYPES];
  logic                       commit = 1'b0;
  logic        [ ROUND_W-1:0] commit_round = '0;
  logic                       final_in_valid = 1'b0;
  logic        [ ROUND_W-1:0] final_in_round = '0;
  basis_e                     final_in_basis = BASIS_Z;
  logic                       final_in_raw = 1'b0;
  logic                       req_valid = 1'b0;
  logic                       req_ready;
  logic        [ ROUND_W-1:0] req_round = '0;
  basis_e                     req_basis = BASIS_Z;
  logic                       req_raw = 1'b0;
  logic        [FF_TAG_W-1:0] req_tag = '0;
  logic                       rsp_valid;
  logic                       rsp_ready = 1'b0;
  logic        [FF_TAG_W-1:0] rsp_tag;
  logic                       rsp_outcome;
  ff_status_e                 rsp_status;
  logic                       final_valid;
  basis_e                     final_basis;
  logic                       final_outcome;
  logic                       final_raw;
  logic                       count_request;

  int                         request_mask              [       $];
  int                         request_outcome           [       $];
  request_t                   pending                   [       $];
  expect_t                    expected                  [       $];
  int                         errors = 0;
  int                         checks = 0;
  int                         cycles = 0;
  int                         issued = 0;
  int                         accepted = 0;
  int                         answered = 0;
  int                         discarded = 0;
  int                         counted = 0;
  int                         windows = 0;
  int                         status_count              [STATUSES];
  bit                         hold = 1'b0;
  bit                         in_reset = 1'b0;
  int                         last_commit_cycle = -1000;
  int                         previous_count = 0;

  initial begin
    for (int s = 0; s < STATUSES; s++) status_count[s] = 0;
    for (int t = 0; t < TYPES; t++) corr[t] = '0;
  end

  amb_frame u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_run           (run),
      .i_start         (start),
      .i_enable        (enable),
      .i_patch_lost    (patch_lost),
      .i_distance      (distance),
      .i_corr_x_valid  (corr_valid[TYPE_X]),
      .i_corr_x        (corr[TYPE_X]),
      .i_corr_z_valid  (corr_valid[TYPE_Z]),
      .i_corr_z        (corr[TYPE_Z]),
      .i_commit        (commit),
      .i_commit_round  (commit_round),
      .i_final_valid   (final_in_valid),
      .i_final_round   (final_in_round),
      .i_final_basis   (final_in_basis),
      .i_final_raw     (final_in_raw),
      .i_ff_req_valid  (req_valid),
      .o_ff_req_ready  (req_ready),
      .i_ff_req_round  (req_round),
      .i_ff_req_basis  (req_basis),
      .i_ff_req_raw    (req_raw),
      .i_ff_req_tag    (req_tag),
      .o_ff_rsp_valid  (rsp_valid),
      .i_ff_rsp_ready  (rsp_ready),
      .o_ff_rsp_tag    (rsp_tag),
      .o_ff_rsp_outcome(rsp_outcome),
      .o_ff_rsp_status (rsp_status),
      .o_final_valid   (final_valid),
      .o_final_basis   (final_basis),
      .o_final_outcome (final_outcome),
      .o_final_raw     (final_raw),
      .o_count_request (count_request)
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

  function automatic void expect_equal(string what, longint seen, longint expected_value);
    checks++;
    if (seen != expected_value) begin
      fail($sformatf("%s: %0d, expected %0d", what, seen, expected_value));
    end
  endfunction

  // Sequencer side: present each request until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        expect_t item;
        item.mask    = request_mask[pending[0].index];
        item.outcome = request_outcome[pending[0].index];
        item.tag     = pending[0].tag;
        item.index   = pending[0].index;
        expected.push_back(item);
        void'(pending.pop_front());
        accepted++;
      end
      if (pending.size() != 0) begin
        req_valid <= 1'b1;
        req_round <= pending[0].round;
        req_basis <= pending[0].basis;
        req_raw   <= pending[0].raw;
        req_tag   <= pending[0].tag;
      end else begin
        req_valid <= 1'b0;
        req_round <= ROUND_W'($urandom);
      end
    end
  end

  // Check each response against the allowed statuses of its request
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_ready <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) begin
        checks++;
        if (expected.size() == 0) begin
          fail($sformatf("response with tag %0d and no request outstanding", rsp_tag));
        end else begin
          expect_t item;
          item = expected.pop_front();
          expect_equal($sformatf("request %0d response tag", item.index), rsp_tag, item.tag);
          if (!item.mask[rsp_status]) begin
            fail($sformatf(
                 "request %0d status %0d, allowed mask %0h", item.index, rsp_status, item.mask));
          end
          if (rsp_status == FF_OK) begin
            expect_equal($sformatf("request %0d outcome", item.index), rsp_outcome, item.outcome);
          end else begin
            expect_equal($sformatf("request %0d outcome of a refusal", item.index), rsp_outcome, 0);
          end
          status_count[rsp_status]++;
        end
        answered++;
      end
      rsp_ready <= !hold && ($urandom_range(2) != 0);
    end
  end

  // Count requests, and nothing may pass in or just after a reset. The reset is synchronous,
  // so its first cycle still shows the old outputs.
  always @(posedge clk) begin
    if (!rst_n && in_reset) begin
      checks++;
      if (req_ready || rsp_valid) fail("request ready or response valid in reset");
    end
    if (!rst_n) begin
      in_reset = 1'b1;
    end else begin
      if (in_reset) begin
        checks++;
        if (req_ready || rsp_valid)
          fail("request ready or response valid in the first cycle after reset");
      end
      in_reset = 1'b0;
      if (count_request) counted++;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_answered(int count);
    int waited = 0;
    while (answered < count) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail($sformatf("%0d responses after %0d cycles, expected %0d", answered, waited, count));
        return;
      end
    end
  endtask

  task automatic wait_until_taken();
    int waited = 0;
    while (pending.size() != 0 || req_valid) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail($sformatf("%0d requests not taken after %0d cycles", pending.size(), waited));
        return;
      end
    end
  endtask

  // Drive one window as the window manager does: its corrections as they are collected, then the
  // commit with the FINAL record of a final window
  task automatic send_window(int handle);
    int          first;
    int          count;
    int          final_flag;
    int          final_round;
    int          basis;
    int          raw;
    int          settle;
    int          entries     [TYPES];
    correction_t items       [TYPES] [$];
    string       keyword;
    void'($fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d",
        first,
        count,
        final_flag,
        final_round,
        basis,
        raw,
        settle,
        entries[TYPE_X],
        entries[TYPE_Z]
    ));
    for (int t = 0; t < TYPES; t++) begin
      for (int n = 0; n < entries[t]; n++) begin
        correction_t     item;
        int              kind;
        longint unsigned round;
        int              index;
        void'($fscanf(handle, "%s %d %d %d", keyword, kind, round, index));
        item.kind  = corr_kind_e'(kind);
        item.layer = LAYER_W'(round - first);
        item.index = DATA_W'(index);
        items[t].push_back(item);
      end
    end

    // Stream the corrections with gaps
    while (items[TYPE_X].size() != 0 || items[TYPE_Z].size() != 0) begin
      for (int t = 0; t < TYPES; t++) begin
        if (items[t].size() != 0 && $urandom_range(3) != 0) begin
          corr_valid[t] <= 1'b1;
          corr[t]       <= items[t].pop_front();
        end else begin
          corr_valid[t] <= 1'b0;
          corr[t]       <= CORR_W'($urandom);
        end
      end
      @(posedge clk);
    end
    corr_valid <= '0;

    // Commit once the previous window's rounds are written, as a window always takes longer
    while (cycles < last_commit_cycle + previous_count + COMMIT_GAP) @(posedge clk);
    commit       <= 1'b1;
    commit_round <= ROUND_W'(first + count - 1);
    if (final_flag != 0) begin
      final_in_valid <= 1'b1;
      final_in_round <= ROUND_W'(final_round);
      final_in_basis <= basis_e'(basis);
      final_in_raw   <= raw[0];
    end
    @(posedge clk);
    commit         <= 1'b0;
    final_in_valid <= 1'b0;
    last_commit_cycle = cycles;
    previous_count    = count;
    windows++;
    if (settle != 0) begin
      wait_cycles(SETTLE_CYCLES);
    end
  endtask

  initial begin
    string vectors;
    string keyword;
    int    handle;
    int    count;
    int    ops;
    int    value;
    int    mask;
    int    outcome;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      vectors = "frame_vectors.txt";
    end
    handle = $fopen(vectors, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", vectors);
      $fatal(1, "no vectors");
    end
    void'($fscanf(handle, "%s %d", keyword, count));
    for (int r = 0; r < count; r++) begin
      void'($fscanf(handle, "%d %d", mask, outcome));
      request_mask.push_back(mask);
      request_outcome.push_back(outcome);
    end
    void'($fscanf(handle, "%s %d", keyword, ops));
    $display("frame: %0d requests, %0d operations from %s", count, ops, vectors);

    wait_cycles(RESET_CYCLES + 1);
    rst_n <= 1'b1;
    wait_cycles(2);

    for (int op = 0; op < ops; op++) begin
      void'($fscanf(handle, "%s", keyword));
      case (keyword)
        "x": begin
          void'($fscanf(handle, "%d", value));
          distance <= DIST_W'(value);
          @(posedge clk);
        end
        "enable": begin
          $display("frame: enable at cycle %0d, d=%0d", cycles, distance);
          enable     <= 1'b1;
          run        <= 1'b1;
          start      <= 1'b1;
          patch_lost <= 1'b0;
          @(posedge clk);
          start <= 1'b0;
          last_commit_cycle = -1000;
          previous_count    = 0;
        end
        "disable": begin
          enable     <= 1'b0;
          run        <= 1'b0;
          patch_lost <= 1'b0;
          @(posedge clk);
        end
        "lost": begin
          patch_lost <= 1'b1;
          run        <= 1'b0;
          @(posedge clk);
        end
        "reset": begin
          $display("frame: core reset at cycle %0d, %0d requests discarded", cycles,
                   expected.size());
          discarded += expected.size();
          expected.delete();
          pending.delete();
          rst_n      <= 1'b0;
          enable     <= 1'b0;
          run        <= 1'b0;
          patch_lost <= 1'b0;
          wait_cycles(RESET_CYCLES);
          rst_n <= 1'b1;
        end
        "sync":  wait_until_taken();
        "idle": begin
          void'($fscanf(handle, "%d", value));
          wait_cycles(value);
        end
        "hold":  hold = 1'b1;
        "free":  hold = 1'b0;
        "full": begin
          wait_cycles(FULL_WAIT_CYCLES);
          expect_equal("requests outstanding with responses stalled",
                       accepted - answered - discarded, FF_FIFO_DEPTH);
          expect_equal("request ready with the FIFO full", req_ready, 0);
        end
        "drain": begin
          void'($fscanf(handle, "%d", value));
          wait_until_answered(value);
          wait_cycles(2);
          expect_equal("responses after a drain", answered, value);
        end
        "q": begin
          request_t item;
          int       round;
          int       basis;
          int       raw;
          int       tag;
          void'($fscanf(handle, "%d %d %d %d", round, basis, raw, tag));
          item.round = ROUND_W'(round);
          item.basis = basis_e'(basis);
          item.raw   = raw[0];
          item.tag   = FF_TAG_W'(tag);
          item.index = issued;
          pending.push_back(item);
          issued++;
          if ($urandom_range(1) == 0) @(posedge clk);
        end
        "w":     send_window(handle);
        "final": begin
          int basis;
          int raw;
          void'($fscanf(handle, "%d %d %d", basis, raw, outcome));
          wait_cycles(SETTLE_CYCLES);
          expect_equal("final outcome valid", final_valid, 1);
          expect_equal("final basis", final_basis, basis);
          expect_equal("final raw parity", final_raw, raw);
          expect_equal("final outcome", final_outcome, outcome);
          $display("frame: final outcome %0d in basis %0d", final_outcome, final_basis);
        end
        "nofinal": begin
          @(posedge clk);
          expect_equal("final outcome valid after a new start", final_valid, 0);
        end
        default: fail($sformatf("unknown operation %s", keyword));
      endcase
    end
    $fclose(handle);
    wait_cycles(SETTLE_CYCLES);
    expect_equal("requests counted", counted, accepted);

    $display(
        "frame: %0d windows, %0d requests taken, %0d answered (OK %0d, LOST %0d, EXPIRED %0d, INVALID %0d), %0d checks",
        windows, accepted, answered, status_count[FF_OK], status_count[FF_LOST],
        status_count[FF_EXPIRED], status_count[FF_INVALID], checks);
    if (errors == 0) begin
      $display("PASS: frame tracker, %0d requests", accepted);
    end else begin
      $display("FAIL: frame tracker, %0d errors", errors);
    end
    $finish;
  end

endmodule
