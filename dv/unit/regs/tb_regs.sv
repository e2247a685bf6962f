// Register file and APB bridge testbench

module tb_regs;
  import amb_pkg::*;

  localparam realtime CLK_PERIOD = 12.5ns;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned TRANSFER_LIMIT = 200;
  localparam int unsigned INIT_UNITS = 4;
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned COUNTERS = 13;
  localparam int unsigned COUNT_STALL_CYCLES = 10;
  localparam int unsigned COUNT_MARK_OVERFLOWS = 12;
  localparam logic [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam logic [31:0] ID_VALUE = 32'h414D_4251;

  // Register map
  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C
  } access_e;

  typedef struct {
    logic [11:0]     offset;
    string           name;
    access_e access;
    bit              fixed;
    logic [31:0]     reset;
    logic [31:0]     mask;
    string           group;
  } reg_info_t;

  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] CONFIG = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] LOST_CAUSE = 12'h010;
  localparam logic [11:0] QUEUE_DEPTH = 12'h014;
  localparam logic [11:0] COMMIT_ROUND = 12'h018;
  localparam logic [11:0] FINAL_OUTCOME = 12'h01C;
  localparam logic [11:0] ROUND_PERIOD = 12'h020;
  localparam logic [11:0] ROUND_TIMEOUT = 12'h024;
  localparam logic [11:0] START_TIMEOUT = 12'h028;
  localparam logic [11:0] LINK_LIMIT = 12'h02C;
  localparam logic [11:0] WINDOW_BUDGET = 12'h030;
  localparam logic [11:0] CLUSTER_CAP = 12'h034;
  localparam logic [11:0] HOT_THRESHOLD = 12'h038;
  localparam logic [11:0] STALL_DEPTH = 12'h03C;
  localparam logic [11:0] STALL_TIME = 12'h040;
  localparam logic [11:0] THROTTLE_1 = 12'h044;
  localparam logic [11:0] GRANT_SPACING_1 = 12'h054;
  localparam logic [11:0] RATE = 12'h064;
  localparam logic [11:0] DECODE_TIME = 12'h068;
  localparam logic [11:0] TABLE_STATUS = 12'h06C;
  localparam logic [11:0] COUNTER_BASE = 12'h080;
  localparam logic [11:0] IRQ_STATUS = 12'h0C0;
  localparam logic [11:0] IRQ_ENABLE = 12'h0C4;
  localparam logic [11:0] TABLE_X = 12'h100;
  localparam logic [11:0] TABLE_Z = 12'h140;
  localparam logic [11:0] TABLE_TIME = 12'h180;
  localparam logic [11:0] TABLE_CORR = 12'h1BC;
  localparam int unsigned DATA_WORDS = 16;
  localparam int unsigned TIME_WORDS = 15;
  localparam logic [31:0] TABLE_RESET = 32'h2222_2222;
  localparam logic [31:0] TABLE_CORR_RESET = 32'h0000_0011;
  localparam logic [31:0] TABLE_CORR_FIELDS = 32'h0000_00FF;
  localparam logic [31:0] CONFIG_CORRELATE = 32'h0000_0020;
  localparam logic [3:0] CTRL_APPLY = 4'h4;

  reg_info_t reg_map      [$];
  reg_info_t reg_by_offset[logic [11:0]];

  function automatic void add_reg(logic [11:0] offset, string name, access_e access,
                                  logic [31:0] reset, logic [31:0] mask, bit fixed = 1'b1,
                                  string group = "");
    reg_info_t info;
    info.offset = offset;
    info.name   = name;
    info.access = access;
    info.fixed  = fixed;
    info.reset  = reset;
    info.mask   = mask;
    info.group  = group;
    reg_map.push_back(info);
    reg_by_offset[offset] = info;
  endfunction

  function automatic void build_map();
    string counter_names[COUNTERS] = '{
        "FRAMES_OK",
        "CRC_ERRORS",
        "LENGTH_ERRORS",
        "HEADER_ERRORS",
        "DUPLICATES",
        "LATE_FRAMES",
        "GAP_ROUNDS",
        "TIMEOUT_ROUNDS",
        "WINDOWS",
        "GRANTS",
        "STALL_CYCLES",
        "FF_REQUESTS",
        "MARK_OVERFLOWS"
    };
    add_reg(ID, "ID", ACCESS_RO, ID_VALUE, '0);
    add_reg(CTRL, "CTRL", ACCESS_RW, 32'h0, 32'h1);
    add_reg(CONFIG, "CONFIG", ACCESS_RW, 32'd11, 32'h3F);
    add_reg(STATUS, "STATUS", ACCESS_RO, 32'h0, '0, 1'b0);
    add_reg(LOST_CAUSE, "LOST_CAUSE", ACCESS_RO, 32'h0, '0, 1'b0);
    add_reg(QUEUE_DEPTH, "QUEUE_DEPTH", ACCESS_RO, 32'h0, '0, 1'b0);
    add_reg(COMMIT_ROUND, "COMMIT_ROUND", ACCESS_RO, 32'h0, '0, 1'b0);
    add_reg(FINAL_OUTCOME, "FINAL_OUTCOME", ACCESS_RO, 32'h0, '0, 1'b0);
    add_reg(ROUND_PERIOD, "ROUND_PERIOD", ACCESS_RW, 32'd80, 32'hFFFF);
    add_reg(ROUND_TIMEOUT, "ROUND_TIMEOUT", ACCESS_RW, 32'd240, 32'hFFFF);
    add_reg(START_TIMEOUT, "START_TIMEOUT", ACCESS_RW, 32'd80000, 32'hFFFF_FFFF);
    add_reg(LINK_LIMIT, "LINK_LIMIT", ACCESS_RW, 32'd8, 32'hFF);
    add_reg(WINDOW_BUDGET, "WINDOW_BUDGET", ACCESS_RW, 32'd12000, 32'hFFFF);
    add_reg(CLUSTER_CAP, "CLUSTER_CAP", ACCESS_RW, 32'd1408, 32'h7FF);
    add_reg(HOT_THRESHOLD, "HOT_THRESHOLD", ACCESS_RW, 32'd128, 32'h1FF);
    add_reg(STALL_DEPTH, "STALL_DEPTH", ACCESS_RW, {16'd160, 16'd224}, 32'h01FF_01FF);
    add_reg(STALL_TIME, "STALL_TIME", ACCESS_RW, 32'd8000, 32'hFFFF);
    add_reg(THROTTLE_1, "THROTTLE_1", ACCESS_RW, {16'd48, 16'd64}, 32'h01FF_01FF);
    add_reg(THROTTLE_1 + 4, "THROTTLE_2", ACCESS_RW, {16'd80, 16'd96}, 32'h01FF_01FF);
    add_reg(THROTTLE_1 + 8, "THROTTLE_3", ACCESS_RW, {16'd112, 16'd128}, 32'h01FF_01FF);
    add_reg(THROTTLE_1 + 12, "THROTTLE_4", ACCESS_RW, {16'd144, 16'd160}, 32'h01FF_01FF);
    add_reg(GRANT_SPACING_1, "GRANT_SPACING_1", ACCESS_RW, 32'd80, 32'hFFFF);
    add_reg(GRANT_SPACING_1 + 4, "GRANT_SPACING_2", ACCESS_RW, 32'd160, 32'hFFFF);
    add_reg(GRANT_SPACING_1 + 8, "GRANT_SPACING_3", ACCESS_RW, 32'd320, 32'hFFFF);
    add_reg(GRANT_SPACING_1 + 12, "GRANT_SPACING_4", ACCESS_RW, 32'd640, 32'hFFFF);
    add_reg(RATE, "RATE", ACCESS_RW, {16'd3, 16'd80}, 32'h0007_FFFF);
    add_reg(DECODE_TIME, "DECODE_TIME", ACCESS_RO, 32'h0, '0, 1'b0);
    add_reg(TABLE_STATUS, "TABLE_STATUS", ACCESS_RO, 32'h0, '0);
    for (int index = 0; index < COUNTERS; index++) begin
      add_reg(COUNTER_BASE + 12'(4 * index), counter_names[index], ACCESS_RO, 32'h0, '0);
    end
    add_reg(IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C, 32'h0, 32'h3F);
    add_reg(IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 32'h0, 32'h3F);

    // Calibration table words, the last data word holds qubit 120 alone
    for (int word = 0; word < DATA_WORDS; word++) begin
      logic [31:0] mask;
      mask = (word == DATA_WORDS - 1) ? 32'hF : 32'hFFFF_FFFF;
      add_reg(TABLE_X + 12'(4 * word), $sformatf("TABLE_X[%0d]", word), ACCESS_RW,
              TABLE_RESET & mask, mask, 1'b1, "TABLE_X");
      add_reg(TABLE_Z + 12'(4 * word), $sformatf("TABLE_Z[%0d]", word), ACCESS_RW,
              TABLE_RESET & mask, mask, 1'b1, "TABLE_Z");
    end
    for (int word = 0; word < TIME_WORDS; word++) begin
      add_reg(TABLE_TIME + 12'(4 * word), $sformatf("TABLE_TIME[%0d]", word), ACCESS_RW,
              TABLE_RESET, 32'hFFFF_FFFF, 1'b1, "TABLE_TIME");
    end
    add_reg(TABLE_CORR, "TABLE_CORR", ACCESS_RW, TABLE_CORR_RESET, TABLE_CORR_FIELDS, 1'b1,
            "TABLE_CORR");
  endfunction

  function automatic bit is_table_word(logic [11:0] offset);
    return reg_by_offset.exists(offset) && reg_by_offset[offset].group != "";
  endfunction

  // Clocks and resets
  logic                                             clk = 1'b0;
  logic                                             pclk = 1'b0;
  logic                                             rst_n = 1'b1;
  logic                                             presetn = 1'b1;
  realtime                                          pclk_half = 18.5ns;
  realtime                                          last_core_reset_fall = 0;
  realtime                                          last_core_reset_rise = 0;

  // APB
  logic                                             psel = 1'b0;
  logic                                             penable = 1'b0;
  logic                                             pwrite = 1'b0;
  logic          [     APB_ADDR_W-1:0]              paddr = '0;
  logic          [     APB_DATA_W-1:0]              pwdata = '0;
  logic          [     APB_STRB_W-1:0]              pstrb = '0;
  logic          [     APB_DATA_W-1:0]              prdata;
  logic                                             pready;
  logic                                             pslverr;
  logic                                             irq;

  // Crossing
  logic                                             req;
  logic          [     APB_ADDR_W-1:2]              addr;
  logic                                             write;
  logic          [     APB_DATA_W-1:0]              wdata;
  logic          [     APB_STRB_W-1:0]              strb;
  logic                                             ack;
  logic          [     APB_DATA_W-1:0]              rdata;
  logic                                             error;
  logic                                             core_ready;
  logic                                             core_irq;

  // Units seen by the register file
  logic          [     INIT_UNITS-1:0]              init_done = '0;
  logic                                             patch_lost = 1'b0;
  logic          [    LOST_CAUSES-1:0]              lost_cause = '0;
  logic                                             stall_in = 1'b1;
  stall_reason_e                                    stall_reason = STALL_DISABLED;
  logic          [     THROTTLE_W-1:0]              throttle_level = '0;
  logic          [        DEPTH_W-1:0]              depth = '0;
  logic          [        DEPTH_W-1:0]              peak_depth = '0;
  logic                                             commit_any = 1'b0;
  logic          [        ROUND_W-1:0]              commit_round = '0;
  logic                                             final_valid = 1'b0;
  basis_e                                           final_basis = BASIS_Z;
  logic                                             final_outcome = 1'b0;
  logic                                             final_raw = 1'b0;
  logic          [        CYCLE_W-1:0]              avg_decode = '0;
  logic          [        CYCLE_W-1:0]              max_decode = '0;
  logic                                             done = 1'b0;
  logic                                             irq_hot = 1'b0;
  logic          [       COUNTERS-1:0]              count_pulse = '0;
  logic          [     STAB_TYPES-1:0]              overflow_pulse = '0;
  logic                                             table_commit = 1'b0;
  logic                                             table_copy;
  logic          [          GEN_W-1:0]              table_generation;

  // Instance state and configuration out
  logic                                             enable_out;
  logic                                             run_out;
  logic                                             start_out;
  logic                                             initializing_out;
  logic          [         DIST_W-1:0]              distance_out;
  basis_e                                           init_basis_out;
  logic                                             correlate_out;
  logic          [        CYCLE_W-1:0]              round_period_out;
  logic          [        CYCLE_W-1:0]              round_timeout_out;
  logic          [               31:0]              start_timeout_out;
  logic          [                7:0]              link_limit_out;
  logic          [        CYCLE_W-1:0]              window_budget_out;
  logic          [         NODE_W-1:0]              cluster_cap_out;
  logic          [                8:0]              hot_threshold_out;
  logic          [        DEPTH_W-1:0]              stall_depth_rise_out;
  logic          [        DEPTH_W-1:0]              stall_depth_release_out;
  logic          [        CYCLE_W-1:0]              stall_time_out;
  logic          [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] throttle_rise_out;
  logic          [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] throttle_release_out;
  logic          [THROTTLE_LEVELS-1:0][CYCLE_W-1:0] grant_spacing_out;
  logic          [        CYCLE_W-1:0]              rate_hyst_out;
  logic          [    AVG_SHIFT_W-1:0]              avg_shift_out;
  logic                                             config_write_out;
  cal_table_t                                       shadow_out;
  logic                                             table_pending_out;

  // Bookkeeping
  string                                            test_name;
  int                                               errors = 0;
  int                                               checks = 0;
  int                                               transfers = 0;
  int                                               bridge_errors = 0;
  int                                               core_cycles = 0;
  int                                               longest_wait = 0;

  amb_apb_bridge u_bridge (
      .i_pclk      (pclk),
      .i_presetn   (presetn),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .o_prdata    (prdata),
      .o_pready    (pready),
      .o_pslverr   (pslverr),
      .o_irq       (irq),
      .o_req       (req),
      .o_addr      (addr),
      .o_write     (write),
      .o_wdata     (wdata),
      .o_strb      (strb),
      .i_ack       (ack),
      .i_rdata     (rdata),
      .i_error     (error),
      .i_core_ready(core_ready),
      .i_irq       (core_irq)
  );

  amb_regs #(
      .INIT_UNITS(INIT_UNITS)
  ) u_regs (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_req                 (req),
      .i_addr                (addr),
      .i_write               (write),
      .i_wdata               (wdata),
      .i_strb                (strb),
      .o_ack                 (ack),
      .o_rdata               (rdata),
      .o_error               (error),
      .o_core_ready          (core_ready),
      .o_irq                 (core_irq),
      .i_init_done           (init_done),
      .o_enable              (enable_out),
      .o_run                 (run_out),
      .o_start               (start_out),
      .o_initializing        (initializing_out),
      .o_distance            (distance_out),
      .o_init_basis          (init_basis_out),
      .o_correlate           (correlate_out),
      .o_round_period        (round_period_out),
      .o_round_timeout       (round_timeout_out),
      .o_start_timeout       (start_timeout_out),
      .o_link_limit          (link_limit_out),
      .o_window_budget       (window_budget_out),
      .o_cluster_cap         (cluster_cap_out),
      .o_hot_threshold       (hot_threshold_out),
      .o_stall_depth_rise    (stall_depth_rise_out),
      .o_stall_depth_release (stall_depth_release_out),
      .o_stall_time          (stall_time_out),
      .o_throttle_rise       (throttle_rise_out),
      .o_throttle_release    (throttle_release_out),
      .o_grant_spacing       (grant_spacing_out),
      .o_rate_hyst           (rate_hyst_out),
      .o_avg_shift           (avg_shift_out),
      .i_patch_lost          (patch_lost),
      .i_lost_cause          (lost_cause),
      .i_stall               (stall_in),
      .i_stall_reason        (stall_reason),
      .i_throttle_level      (throttle_level),
      .i_depth               (depth),
      .i_peak_depth          (peak_depth),
      .i_commit_any          (commit_any),
      .i_commit_round        (commit_round),
      .i_final_valid         (final_valid),
      .i_final_basis         (final_basis),
      .i_final_outcome       (final_outcome),
      .i_final_raw           (final_raw),
      .i_avg_decode          (avg_decode),
      .i_max_decode          (max_decode),
      .i_done                (done),
      .i_irq_hot             (irq_hot),
      .i_count_frames_ok     (count_pulse[0]),
      .i_count_crc_errors    (count_pulse[1]),
      .i_count_length_errors (count_pulse[2]),
      .i_count_header_errors (count_pulse[3]),
      .i_count_duplicates    (count_pulse[4]),
      .i_count_late_frames   (count_pulse[5]),
      .i_count_gap_rounds    (count_pulse[6]),
      .i_count_timeout_rounds(count_pulse[7]),
      .i_count_windows       (count_pulse[8]),
      .i_count_grants        (count_pulse[9]),
      .i_count_ff_requests   (count_pulse[11]),
      .i_count_mark_overflows(overflow_pulse),
      .o_config_write        (config_write_out),
      .o_shadow              (shadow_out),
      .o_table_pending       (table_pending_out),
      .i_table_copy          (table_copy),
      .i_table_generation    (table_generation)
  );

  // Active table unit as the instance wires it: the copy rule and the generation count
  assign table_copy = table_pending_out && (table_commit || !enable_out);

  always @(posedge clk) begin
    if (!rst_n) begin
      table_generation <= '0;
    end else if (table_copy) begin
      table_generation <= table_generation + 1'b1;
    end
  end

  always #(CLK_PERIOD / 2) clk = ~clk;

  // Assert both resets before the first edge, so no edge sees a reset that was never applied
  initial begin
    #1ns;
    rst_n   = 1'b0;
    presetn = 1'b0;
  end

  initial begin
    #3.1ns;
    forever begin
      #(pclk_half);
      pclk = ~pclk;
    end
  end

  // Stop a hung run
  always @(posedge clk) begin
    core_cycles++;
    if (core_cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d core cycles", core_cycles);
      $fatal(1, "watchdog");
    end
  end

  always @(negedge rst_n) last_core_reset_fall = $realtime;
  always @(posedge rst_n) last_core_reset_rise = $realtime;

  task automatic fail(string message);
    errors++;
    if (errors <= 40) begin
      $error("%s", message);
    end
  endtask

  task automatic expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    checks++;
    if (seen !== expected) begin
      fail($sformatf("%s is %h, model %h", what, seen, expected));
    end
  endtask

  task automatic expect_true(string what, bit condition);
    checks++;
    if (!condition) begin
      fail(what);
    end
  endtask

  // Core-side register model

  logic [     31:0] model_reg                      [logic      [11:0]];
  logic [     31:0] model_count                    [COUNTERS];
  logic [IRQ_W-1:0] model_irq;
  logic             model_irq_line;
  logic             model_enable;
  logic             model_init;
  logic             model_started;
  logic             model_previous_lost;
  logic             model_previous_done;
  logic             model_previous_stall;
  logic             model_previous_level_zero;
  logic             model_pending;
  logic [GEN_W-1:0] model_generation;
  int               model_copies = 0;

  // The transfer the APB master has handed to the bridge
  logic             pending_valid = 1'b0;
  logic             pending_write;
  logic [     11:0] pending_addr;
  logic [     31:0] pending_data;
  logic [      3:0] pending_strb;
  int               pending_performed = 0;
  logic [     31:0] pending_rdata;
  logic             pending_error;

  // Same-cycle stimulus requests, applied in the cycle the core takes the access
  logic             inject_count_on_access = 1'b0;
  logic             inject_hot_on_access = 1'b0;
  logic             inject_commit_on_access = 1'b0;

  function automatic logic [31:0] byte_mask(logic [3:0] strobes);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) begin
      mask[8*lane+:8] = {8{strobes[lane]}};
    end
    return mask;
  endfunction

  function automatic bit distance_ok(logic [3:0] value);
    return value == 3 || value == 5 || value == 7 || value == 9 || value == 11;
  endfunction

  function automatic bit mapped(logic [11:0] offset);
    return reg_by_offset.exists({offset[11:2], 2'b00});
  endfunction

  // Value of a register in the current cycle
  function automatic logic [31:0] model_read(logic [11:0] offset);
    logic      [31:0] value;
    reg_info_t        info;
    value = '0;
    info  = reg_by_offset[offset];
    case (offset)
      ID:            value = ID_VALUE;
      CTRL:          value = {31'b0, model_enable};
      STATUS: begin
        value[0]    = model_enable;
        value[1]    = model_init;
        value[2]    = model_enable && !done && !patch_lost;
        value[3]    = model_enable && done;
        value[4]    = patch_lost;
        value[5]    = stall_in;
        value[8:6]  = stall_reason;
        value[11:9] = throttle_level;
      end
      LOST_CAUSE:    value = 32'(lost_cause);
      QUEUE_DEPTH:   value = {7'b0, peak_depth, 7'b0, depth};
      COMMIT_ROUND:  value = commit_any ? commit_round : 32'hFFFF_FFFF;
      FINAL_OUTCOME: value = {28'b0, final_raw, final_outcome, final_basis, final_valid};
      DECODE_TIME:   value = {max_decode, avg_decode};
      TABLE_STATUS:  value = {23'b0, model_pending, 4'b0, model_generation};
      IRQ_STATUS:    value = 32'(model_irq);
      default: begin
        if (offset >= COUNTER_BASE && offset < COUNTER_BASE + 4 * COUNTERS) begin
          value = model_count[(offset-COUNTER_BASE)/4];
        end else begin
          value = model_reg[offset] & info.mask;
        end
      end
    endcase
    return value;
  endfunction

  task automatic model_core_reset();
    foreach (reg_map[index]) begin
      if (reg_map[index].access == ACCESS_RW) begin
        model_reg[reg_map[index].offset] = reg_map[index].reset;
      end
    end
    foreach (model_count[index]) model_count[index] = '0;
    model_irq                 = '0;
    model_irq_line            = 1'b0;
    model_enable              = 1'b0;
    model_init                = 1'b1;
    model_started             = 1'b0;
    model_previous_lost       = 1'b0;
    model_previous_done       = 1'b0;
    model_previous_stall      = 1'b1;
    model_previous_level_zero = 1'b1;
    model_pending             = 1'b0;
    model_generation          = '0;
  endtask

  // Carry out the pending transfer
  task automatic model_access(output bit clear_counters, output logic [IRQ_W-1:0] w1c,
                              output bit apply, output bit config_written);
    logic      [11:0] offset;
    logic      [31:0] mask;
    logic      [31:0] merged;
    bit               refused;
    reg_info_t        info;
    clear_counters = 1'b0;
    w1c            = '0;
    apply          = 1'b0;
    config_written = 1'b0;
    offset         = {pending_addr[11:2], 2'b00};
    mask           = byte_mask(pending_strb);
    pending_performed++;
    pending_rdata = '0;
    if (!mapped(offset)) begin
      pending_error = 1'b1;
      return;
    end
    info = reg_by_offset[offset];
    if (!pending_write) begin
      pending_error = 1'b0;
      pending_rdata = model_read(offset);
      return;
    end
    refused = info.access == ACCESS_RO;
    if (offset == CONFIG) begin
      refused = model_enable || (pending_strb[0] && !distance_ok(pending_data[3:0]));
    end
    if (offset == CTRL) begin
      refused = pending_strb[0] && pending_data[0] && model_init;
    end
    if (is_table_word(offset)) begin
      refused = model_pending;
    end
    pending_error = refused;
    if (refused) begin
      return;
    end
    case (info.access)
      ACCESS_RW: begin
        merged            = (model_reg[offset] & ~mask) | (pending_data & mask);
        model_reg[offset] = merged & info.mask;
        if (offset == CTRL) begin
          model_enable   = merged[0];
          clear_counters = pending_strb[0] && pending_data[1];
          apply          = pending_strb[0] && pending_data[2];
        end
        config_written = offset == CONFIG;
      end
      ACCESS_W1C: begin
        w1c = IRQ_W'(pending_data & mask);
      end
      default: ;
    endcase
  endtask

  // Compare the core outputs of this cycle with the model
  task automatic check_core_outputs();
    bit run;
    run = model_enable && !model_init && !patch_lost;
    expect_value("o_enable", 32'(enable_out), 32'(model_enable));
    expect_value("o_initializing", 32'(initializing_out), 32'(model_init));
    expect_value("o_run", 32'(run_out), 32'(run));
    expect_value("o_start", 32'(start_out), 32'(run && !model_started));
    expect_value("o_distance", 32'(distance_out), model_reg[CONFIG] & 32'hF);
    expect_value("o_init_basis", 32'(init_basis_out), 32'(model_reg[CONFIG][4]));
    expect_value("o_correlate", 32'(correlate_out), 32'(model_reg[CONFIG][5]));
    expect_value("o_round_period", 32'(round_period_out), model_reg[ROUND_PERIOD]);
    expect_value("o_round_timeout", 32'(round_timeout_out), model_reg[ROUND_TIMEOUT]);
    expect_value("o_start_timeout", start_timeout_out, model_reg[START_TIMEOUT]);
    expect_value("o_link_limit", 32'(link_limit_out), model_reg[LINK_LIMIT]);
    expect_value("o_window_budget", 32'(window_budget_out), model_reg[WINDOW_BUDGET]);
    expect_value("o_cluster_cap", 32'(cluster_cap_out), model_reg[CLUSTER_CAP]);
    expect_value("o_hot_threshold", 32'(hot_threshold_out), model_reg[HOT_THRESHOLD]);
    expect_value("o_stall_depth_rise", 32'(stall_depth_rise_out), 32'(model_reg[STALL_DEPTH][8:0]));
    expect_value("o_stall_depth_release", 32'(stall_depth_release_out),
                 32'(model_reg[STALL_DEPTH][24:16]));
    expect_value("o_stall_time", 32'(stall_time_out), model_reg[STALL_TIME]);
    for (int level = 0; level < THROTTLE_LEVELS; level++) begin
      expect_value($sformatf("o_throttle_rise[%0d]", level), 32'(throttle_rise_out[level]),
                   32'(model_reg[THROTTLE_1+12'(4*level)][8:0]));
      expect_value($sformatf("o_throttle_release[%0d]", level), 32'(throttle_release_out[level]),
                   32'(model_reg[THROTTLE_1+12'(4*level)][24:16]));
      expect_value($sformatf("o_grant_spacing[%0d]", level), 32'(grant_spacing_out[level]),
                   model_reg[GRANT_SPACING_1+12'(4*level)]);
    end
    expect_value("o_rate_hyst", 32'(rate_hyst_out), 32'(model_reg[RATE][15:0]));
    expect_value("o_avg_shift", 32'(avg_shift_out), 32'(model_reg[RATE][18:16]));
    expect_value("core interrupt", 32'(core_irq), 32'(model_irq_line));
    checks++;
    if (shadow_out !== model_shadow()) begin
      fail("shadow table differs from the written table words");
    end
  endtask

  // Shadow table as the table words hold it
  function automatic cal_table_t model_shadow();
    cal_table_t expected;
    for (int q = 0; q < MAX_DATA; q++) begin
      expected.data_x[q] = model_reg[TABLE_X+12'(4*(q/8))][4*(q%8)+:4];
      expected.data_z[q] = model_reg[TABLE_Z+12'(4*(q/8))][4*(q%8)+:4];
    end
    for (int k = 0; k < CAL_TIME_ENTRIES; k++) begin
      expected.time_anc[k] = model_reg[TABLE_TIME+12'(4*(k/8))][4*(k%8)+:4];
    end
    for (int t = 0; t < STAB_TYPES; t++) begin
      expected.correlated[t] = model_reg[TABLE_CORR][4*t+:4];
    end
    return expected;
  endfunction

  always @(posedge clk) begin
    bit                  clear_counters;
    bit                  run;
    logic [   IRQ_W-1:0] w1c;
    logic [   IRQ_W-1:0] irq_event;
    logic [COUNTERS-1:0] pulses;
    logic                done_seen;
    bit                  apply;
    bit                  config_written;
    bit                  enable_before;
    bit                  pending_out;
    bit                  copy;

    if (!rst_n) begin
      model_core_reset();
    end else begin
      check_core_outputs();
      run                          = model_enable && !model_init && !patch_lost;
      done_seen                    = model_enable && done;

      // Events of this cycle
      irq_event                    = '0;
      irq_event[0]                 = patch_lost && !model_previous_lost;
      irq_event[1]                 = done_seen && !model_previous_done;
      irq_event[2]                 = stall_in && !model_previous_stall && model_enable;
      irq_event[3]                 = count_pulse[1] || count_pulse[2] || count_pulse[3];
      irq_event[4]                 = throttle_level != 0 && model_previous_level_zero;
      irq_event[5]                 = irq_hot;
      pulses                       = count_pulse;
      pulses[COUNT_STALL_CYCLES]   = stall_in && model_enable;
      pulses[COUNT_MARK_OVERFLOWS] = 1'b0;

      // The access the core takes in this cycle
      model_irq_line               = |(model_irq & IRQ_W'(model_reg[IRQ_ENABLE]));
      clear_counters               = 1'b0;
      w1c                          = '0;
      apply                        = 1'b0;
      config_written               = 1'b0;
      enable_before                = model_enable;
      if (u_regs.access) begin
        if (!pending_valid) begin
          fail("core took an access that no transfer asked for");
        end else begin
          model_access(clear_counters, w1c, apply, config_written);
        end
      end

      // Table copy: APPLY while disabled is offered at once, otherwise a commit or a disable
      // takes the pending copy
      pending_out = model_pending || (apply && !enable_before);
      copy        = pending_out && (table_commit || !enable_before);
      expect_value("o_table_pending", 32'(table_pending_out), 32'(pending_out));
      expect_value("table copy", 32'(table_copy), 32'(copy));
      expect_value("o_config_write", 32'(config_write_out), 32'(config_written));
      model_pending = (model_pending || apply) && !copy;
      if (copy) begin
        model_generation++;
        model_copies++;
      end

      for (int index = 0; index < COUNTERS; index++) begin
        if (clear_counters) begin
          model_count[index] = '0;
        end else if (pulses[index] && model_count[index] != COUNT_MAX) begin
          model_count[index]++;
        end
      end

      // Each type whose mark list overflowed counts once, both in one cycle count two
      if (!clear_counters) begin
        for (int t = 0; t < STAB_TYPES; t++) begin
          if (overflow_pulse[t] && model_count[COUNT_MARK_OVERFLOWS] != COUNT_MAX) begin
            model_count[COUNT_MARK_OVERFLOWS]++;
          end
        end
      end
      model_irq                 = (model_irq & ~w1c) | irq_event;
      model_started             = model_enable && (model_started || run);
      model_previous_lost       = patch_lost;
      model_previous_done       = done_seen;
      model_previous_stall      = stall_in;
      model_previous_level_zero = throttle_level == 0;
      model_init                = !(&init_done);
    end
  end

  // Pulse an event in the very cycle the core takes an access
  always @(posedge u_regs.access) begin
    if (inject_count_on_access) begin
      count_pulse[0]         = 1'b1;
      inject_count_on_access = 1'b0;
      @(posedge clk);
      count_pulse[0] <= 1'b0;
    end
    if (inject_hot_on_access) begin
      irq_hot              = 1'b1;
      inject_hot_on_access = 1'b0;
      @(posedge clk);
      irq_hot <= 1'b0;
    end
    if (inject_commit_on_access) begin
      table_commit            = 1'b1;
      inject_commit_on_access = 1'b0;
      @(posedge clk);
      table_commit <= 1'b0;
    end
  end

  // Interrupt line and reset behaviour seen on the APB side

  int   irq_stable_pclks = 0;
  int   presetn_high_pclks = 0;
  logic core_irq_seen = 1'b0;
  int   presetn_low_edges = 0;

  always @(posedge pclk) begin
    if (presetn) begin
      presetn_high_pclks++;
    end else begin
      presetn_high_pclks = 0;
    end
    irq_stable_pclks = (core_irq === core_irq_seen) ? irq_stable_pclks + 1 : 0;
    core_irq_seen    = core_irq;

    // During an APB reset the port is ready, error-free and quiet
    if (!presetn && presetn_low_edges > 0) begin
      expect_true("pready high in APB reset", pready === 1'b1);
      expect_true("pslverr low in APB reset", pslverr === 1'b0);
      expect_true("irq low in APB reset", irq === 1'b0);
    end
    if (presetn_high_pclks > 4 && irq_stable_pclks > 4) begin
      expect_value("irq", 32'(irq), 32'(core_irq));
    end
    presetn_low_edges = presetn ? 0 : presetn_low_edges + 1;
  end

  // Crossing payload
  // The core reads address, data and strobes without a synchronizer, so the bridge must hold them
  // from the access until the acknowledge has fallen. The master's random idle bus shows a leak.
  a_payload_held_until_ack_falls :
  assert property (@(posedge clk) disable iff (!rst_n) u_regs.access || ack |-> $stable(
      {addr, write, wdata, strb}
  ))
  else fail($sformatf("crossing payload changed while the core held the access (addr %h)", addr));

  // APB master

  function automatic bit core_was_down(realtime started);
    realtime recovery;
    recovery = 2 * CLK_PERIOD + 4 * 2 * pclk_half;
    return !rst_n || (last_core_reset_fall > 0 && last_core_reset_rise + recovery >= started);
  endfunction

  // One transfer, driven on falling pclk edges and sampled on rising ones
  // The setup phase is driven at once when called on a falling edge with now set.
  task automatic apb(bit write_access, logic [11:0] offset, logic [31:0] data, logic [3:0] strobes,
                     output logic [31:0] read_data, output logic slave_error, output int waited,
                     input bit now = 1'b0);
    realtime started;
    if (!now) begin
      @(negedge pclk);
    end
    started           = $realtime;
    pending_valid     = 1'b1;
    pending_write     = write_access;
    pending_addr      = offset;
    pending_data      = data;
    pending_strb      = write_access ? strobes : '0;
    pending_performed = 0;
    psel              = 1'b1;
    penable           = 1'b0;
    pwrite            = write_access;
    paddr             = offset;
    pwdata            = data;
    pstrb             = write_access ? strobes : '0;
    @(posedge pclk);
    @(negedge pclk);
    penable = 1'b1;
    @(posedge pclk);
    waited = 0;
    while (pready !== 1'b1) begin
      waited++;
      if (waited > TRANSFER_LIMIT) begin
        $display("FAIL: transfer to %h never completed", offset);
        $fatal(1, "APB transfer hung");
      end
      @(posedge pclk);
    end
    read_data   = prdata;
    slave_error = pslverr;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
    pwdata  = $urandom;
    paddr   = 12'($urandom);
    transfers++;
    longest_wait = (waited > longest_wait) ? waited : longest_wait;

    // Judge the outcome against what the core was seen to do
    if (pending_performed == 1) begin
      expect_value($sformatf("%s %h error", write_access ? "write" : "read", offset),
                   32'(slave_error), 32'(pending_error));
      expect_value($sformatf("%s %h data", write_access ? "write" : "read", offset), read_data,
                   pending_rdata);
    end else if (pending_performed == 0) begin
      bridge_errors++;
      expect_true($sformatf("transfer to %h ended without the core and without PSLVERR", offset),
                  slave_error === 1'b1 && read_data === '0);
      expect_true($sformatf("transfer to %h failed while the core was up", offset), core_was_down(
                  started));
    end else begin
      fail($sformatf("transfer to %h carried out %0d times", offset, pending_performed));
    end
    pending_valid = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] offset, logic [31:0] data, logic [3:0] strobes = 4'hF,
                           output logic slave_error);
    logic [31:0] ignored;
    int          waited;
    apb(1'b1, offset, data, strobes, ignored, slave_error, waited);
  endtask

  task automatic read_reg(logic [11:0] offset, output logic [31:0] data, output logic slave_error);
    int waited;
    apb(1'b0, offset, '0, '0, data, slave_error, waited);
  endtask

  task automatic write_ok(logic [11:0] offset, logic [31:0] data, logic [3:0] strobes = 4'hF);
    logic slave_error;
    write_reg(offset, data, strobes, slave_error);
    expect_true($sformatf("write %h accepted", offset), !slave_error);
  endtask

  task automatic write_refused(string why, logic [11:0] offset, logic [31:0] data,
                               logic [3:0] strobes = 4'hF);
    logic slave_error;
    write_reg(offset, data, strobes, slave_error);
    expect_true($sformatf("%s refused", why), slave_error);
  endtask

  task automatic read_expect(logic [11:0] offset, logic [31:0] expected);
    logic [31:0] data;
    logic        slave_error;
    read_reg(offset, data, slave_error);
    expect_value($sformatf("read %h", offset), data, expected);
    expect_true($sformatf("read %h accepted", offset), !slave_error);
  endtask

  task automatic pclk_cycles(int count);
    repeat (count) @(posedge pclk);
  endtask

  task automatic clk_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Read back every register and compare with the model
  task automatic read_all(string when);
    logic [31:0] data;
    logic        slave_error;
    foreach (reg_map[index]) begin
      read_reg(reg_map[index].offset, data, slave_error);
    end
    $display("%s: read back %0d registers", when, reg_map.size());
  endtask

  // Stimulus of the units, core domain

  task automatic finish_init();
    @(posedge clk);
    init_done <= '1;
    clk_cycles(3);
    @(posedge pclk);
  endtask

  task automatic pulse_counter(int index, int count);
    for (int beat = 0; beat < count; beat++) begin
      @(posedge clk);
      if (index == COUNT_MARK_OVERFLOWS) begin
        overflow_pulse <= STAB_TYPES'(1 << (beat % STAB_TYPES));
      end else begin
        count_pulse[index] <= 1'b1;
      end
      @(posedge clk);
      count_pulse[index] <= 1'b0;
      overflow_pulse     <= '0;
    end
  endtask

  // Pulse the mark list overflow of both types in the same cycles
  task automatic pulse_both_overflows(int count);
    for (int beat = 0; beat < count; beat++) begin
      @(posedge clk);
      overflow_pulse <= '1;
    end
    @(posedge clk);
    overflow_pulse <= '0;
  endtask

  task automatic random_status();
    @(posedge clk);
    patch_lost     <= $urandom_range(1);
    lost_cause     <= LOST_CAUSES'($urandom);
    stall_reason   <= stall_reason_e'($urandom_range(6));
    depth          <= DEPTH_W'($urandom_range(256));
    peak_depth     <= DEPTH_W'($urandom_range(256));
    commit_any     <= $urandom_range(1);
    commit_round   <= $urandom;
    final_valid    <= $urandom_range(1);
    final_basis    <= basis_e'($urandom_range(1));
    final_outcome  <= $urandom_range(1);
    final_raw      <= $urandom_range(1);
    avg_decode     <= CYCLE_W'($urandom);
    max_decode     <= CYCLE_W'($urandom);
    done           <= $urandom_range(1);
    throttle_level <= THROTTLE_W'($urandom_range(4));
    stall_in       <= $urandom_range(1);
    @(posedge pclk);
  endtask

  task automatic quiet_status();
    @(posedge clk);
    patch_lost     <= 1'b0;
    done           <= 1'b0;
    stall_in       <= 1'b0;
    throttle_level <= '0;
    count_pulse    <= '0;
    irq_hot        <= 1'b0;
    @(posedge pclk);
  endtask

  // Tests

  // Reset values, access types, strobes and the whole address space
  task automatic test_access();
    logic [31:0] data;
    logic        slave_error;
    logic [11:0] offset;
    int          unmapped = 0;
    $display("access: reset values while initializing");
    foreach (reg_map[index]) begin
      if (reg_map[index].fixed) begin
        read_expect(reg_map[index].offset, reg_map[index].reset);
      end
    end
    read_all("access");
    write_refused("enable during initialization", CTRL, 32'h1);
    write_ok(CTRL, 32'h0);
    finish_init();
    read_expect(STATUS, model_read(STATUS));

    $display("access: every word address");
    for (int word = 0; word < 1024; word++) begin
      offset = 12'(4 * word);
      read_reg(offset, data, slave_error);
      if (!mapped(offset)) begin
        unmapped++;
        write_reg(offset, $urandom, 4'hF, slave_error);
      end
    end
    $display("access: %0d unmapped words refused", unmapped);
    expect_true("unmapped count", unmapped == 1024 - reg_map.size());

    $display("access: random writes with random strobes");
    for (int beat = 0; beat < 600; beat++) begin
      offset = (beat % 8 == 0) ? 12'($urandom) & 12'hFFC :
          reg_map[$urandom_range(reg_map.size()-1)].offset;
      if (offset == CTRL) begin
        continue;
      end
      if ($urandom_range(9) == 0) begin
        offset[1:0] = 2'($urandom);
      end
      write_reg(offset, $urandom, 4'($urandom), slave_error);
      read_reg(offset, data, slave_error);
      if (beat % 50 == 0) begin
        random_status();
      end
    end
    read_all("access");
  endtask

  // Refusals with PSLVERR
  task automatic test_errors();
    $display("errors: read-only, configuration and enable rules");
    foreach (reg_map[index]) begin
      if (reg_map[index].access == ACCESS_RO) begin
        write_refused({"write to ", reg_map[index].name}, reg_map[index].offset, $urandom);
      end
    end
    for (int value = 0; value < 16; value++) begin
      if (distance_ok(4'(value))) begin
        write_ok(CONFIG, 32'(value) | 32'h10);
        read_expect(CONFIG, 32'(value) | 32'h10);
      end else begin
        write_refused($sformatf("distance %0d", value), CONFIG, 32'(value));
        read_expect(CONFIG, model_reg[CONFIG]);
      end
    end
    write_ok(CONFIG, 32'h0000_0000, 4'b0000);
    write_ok(CONFIG, 32'h0000_0002, 4'b1110);
    write_ok(CONFIG, 32'd7);
    write_ok(CTRL, 32'h1);
    write_refused("CONFIG while enabled", CONFIG, 32'd9);
    write_refused("CONFIG without strobes while enabled", CONFIG, 32'd9, 4'b0000);
    read_expect(CONFIG, 32'd7);
    write_ok(STALL_TIME, 32'd1234);
    write_ok(CTRL, 32'h0);
    write_ok(CONFIG, 32'd9);

    // CORRELATE is written with CONFIG, only while disabled
    write_ok(CONFIG, 32'd7 | CONFIG_CORRELATE);
    read_expect(CONFIG, 32'd7 | CONFIG_CORRELATE);
    write_ok(CTRL, 32'h1);
    write_refused("CORRELATE cleared while enabled", CONFIG, 32'd7);
    write_refused("CORRELATE byte while enabled", CONFIG, 32'h0, 4'b0001);
    read_expect(CONFIG, 32'd7 | CONFIG_CORRELATE);
    write_ok(CTRL, 32'h0);
    write_ok(CONFIG, 32'd9);
    read_expect(CONFIG, 32'd9);
    write_ok(CTRL, 32'h1);
    write_refused("CORRELATE set while enabled", CONFIG, 32'd9 | CONFIG_CORRELATE);
    read_expect(CONFIG, 32'd9);
    write_ok(CTRL, 32'h0);

    // A new initialization pass refuses enable, nothing else
    @(posedge clk);
    init_done[2] <= 1'b0;
    clk_cycles(3);
    write_refused("enable while initializing", CTRL, 32'h3);
    write_ok(CTRL, 32'h2);
    write_ok(CTRL, 32'h1, 4'b0000);
    finish_init();
    write_ok(CTRL, 32'h1);
    read_expect(STATUS, model_read(STATUS));
    write_ok(CTRL, 32'h0);
  endtask

  // Counters count, saturate and clear, and clear wins
  task automatic test_counters();
    int          counts      [COUNTERS];
    logic [31:0] data;
    logic        slave_error;
    $display("counters: increment, saturate and clear");
    quiet_status();
    foreach (counts[index]) counts[index] = $urandom_range(1, 9);
    fork
      for (int index = 0; index < COUNTERS; index++) begin
        if (index != COUNT_STALL_CYCLES) begin
          pulse_counter(index, counts[index]);
        end
      end
      begin
        for (int round = 0; round < 40; round++) begin
          read_reg(COUNTER_BASE + 12'(4 * $urandom_range(COUNTERS - 1)), data, slave_error);
        end
      end
    join
    clk_cycles(2);
    @(posedge pclk);
    for (int index = 0; index < COUNTERS; index++) begin
      read_reg(COUNTER_BASE + 12'(4 * index), data, slave_error);
    end

    // Stall cycles count only while enabled
    @(posedge clk);
    stall_in <= 1'b1;
    clk_cycles(20);
    stall_in <= 1'b0;
    write_ok(CTRL, 32'h1);
    @(posedge clk);
    stall_in <= 1'b1;
    clk_cycles(17);
    stall_in <= 1'b0;
    @(posedge pclk);
    read_expect(COUNTER_BASE + 12'(4 * COUNT_STALL_CYCLES), model_count[COUNT_STALL_CYCLES]);
    expect_true("stall cycles counted", model_count[COUNT_STALL_CYCLES] >= 17);
    write_ok(CTRL, 32'h0);

    // Preload near the top and run into saturation
    preload_counters(32'hFFFF_FFFC);
    fork
      for (int index = 0; index < COUNTERS; index++) begin
        if (index != COUNT_STALL_CYCLES) begin
          pulse_counter(index, 6);
        end
      end
      begin
        for (int round = 0; round < 30; round++) begin
          read_reg(COUNTER_BASE + 12'(4 * $urandom_range(COUNTERS - 1)), data, slave_error);
        end
      end
    join
    for (int index = 0; index < COUNTERS; index++) begin
      if (index != COUNT_STALL_CYCLES) begin
        read_expect(COUNTER_BASE + 12'(4 * index), COUNT_MAX);
      end
    end

    // Clear every counter
    write_ok(CTRL, 32'h2);
    for (int index = 0; index < COUNTERS; index++) begin
      read_expect(COUNTER_BASE + 12'(4 * index), 32'h0);
    end

    // An increment in the cycle of the clear is lost
    pulse_counter(0, 5);
    inject_count_on_access = 1'b1;
    write_ok(CTRL, 32'h2);
    expect_true("increment was injected", !inject_count_on_access);
    read_expect(COUNTER_BASE, 32'h0);
    pulse_counter(0, 1);
    read_expect(COUNTER_BASE, 32'h1);

    // A clear with its strobe off clears nothing
    write_ok(CTRL, 32'h2, 4'b1110);
    read_expect(COUNTER_BASE, 32'h1);

    // Both types of one commit count two, also into saturation
    $display("counters: mark list overflows of both types in one cycle");
    write_ok(CTRL, 32'h2);
    pulse_both_overflows(3);
    pulse_counter(COUNT_MARK_OVERFLOWS, 3);
    read_expect(COUNTER_BASE + 12'(4 * COUNT_MARK_OVERFLOWS), 32'd9);
    preload_counters(32'hFFFF_FFFE);
    pulse_both_overflows(1);
    read_expect(COUNTER_BASE + 12'(4 * COUNT_MARK_OVERFLOWS), COUNT_MAX);
    write_ok(CTRL, 32'h2);
    read_expect(COUNTER_BASE + 12'(4 * COUNT_MARK_OVERFLOWS), 32'h0);
  endtask

  // Load every counter of the design and of the model with one value
  logic [31:0] preload_value;

  task automatic preload_counters(logic [31:0] value);
    preload_value = value;
    @(negedge clk);
    force u_regs.g_counter[0].u_counter.count_r = preload_value;
    force u_regs.g_counter[1].u_counter.count_r = preload_value;
    force u_regs.g_counter[2].u_counter.count_r = preload_value;
    force u_regs.g_counter[3].u_counter.count_r = preload_value;
    force u_regs.g_counter[4].u_counter.count_r = preload_value;
    force u_regs.g_counter[5].u_counter.count_r = preload_value;
    force u_regs.g_counter[6].u_counter.count_r = preload_value;
    force u_regs.g_counter[7].u_counter.count_r = preload_value;
    force u_regs.g_counter[8].u_counter.count_r = preload_value;
    force u_regs.g_counter[9].u_counter.count_r = preload_value;
    force u_regs.g_counter[10].u_counter.count_r = preload_value;
    force u_regs.g_counter[11].u_counter.count_r = preload_value;
    force u_regs.u_mark_overflows.count_r = preload_value;
    foreach (model_count[index]) model_count[index] = value;
    @(negedge clk);
    release u_regs.g_counter[0].u_counter.count_r;
    release u_regs.g_counter[1].u_counter.count_r;
    release u_regs.g_counter[2].u_counter.count_r;
    release u_regs.g_counter[3].u_counter.count_r;
    release u_regs.g_counter[4].u_counter.count_r;
    release u_regs.g_counter[5].u_counter.count_r;
    release u_regs.g_counter[6].u_counter.count_r;
    release u_regs.g_counter[7].u_counter.count_r;
    release u_regs.g_counter[8].u_counter.count_r;
    release u_regs.g_counter[9].u_counter.count_r;
    release u_regs.g_counter[10].u_counter.count_r;
    release u_regs.g_counter[11].u_counter.count_r;
    release u_regs.u_mark_overflows.count_r;
  endtask

  // Interrupt events, enables, W1C and the event that meets a W1C
  task automatic test_irq();
    logic [31:0] data;
    logic        slave_error;
    $display("irq: events, W1C and enables");
    quiet_status();
    write_ok(IRQ_STATUS, 32'h3F);
    write_ok(IRQ_ENABLE, 32'h3F);
    read_expect(IRQ_STATUS, 32'h0);
    expect_true("irq low with no status", irq === 1'b0);

    // Each source alone
    write_ok(CTRL, 32'h1);
    @(posedge clk);
    patch_lost <= 1'b1;
    @(posedge clk);
    patch_lost <= 1'b0;
    @(posedge clk);
    done <= 1'b1;
    @(posedge clk);
    stall_in       <= 1'b1;
    count_pulse[2] <= 1'b1;
    @(posedge clk);
    count_pulse[2] <= 1'b0;
    throttle_level <= 3'd2;
    irq_hot        <= 1'b1;
    @(posedge clk);
    irq_hot <= 1'b0;
    clk_cycles(2);
    @(posedge pclk);
    read_expect(IRQ_STATUS, 32'h3F);
    pclk_cycles(6);
    expect_true("irq high", irq === 1'b1);

    // Clear one bit at a time, byte strobe honoured
    write_ok(IRQ_STATUS, 32'h3F, 4'b1110);
    read_expect(IRQ_STATUS, 32'h3F);
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      write_ok(IRQ_STATUS, 32'(1 << bit_index));
      read_expect(IRQ_STATUS, 32'h3F & ~((32'h2 << bit_index) - 1));
    end
    pclk_cycles(6);
    expect_true("irq low after clearing", irq === 1'b0);

    // Level rises from zero only once, stall rise only while enabled
    @(posedge clk);
    throttle_level <= 3'd4;
    stall_in       <= 1'b0;
    done           <= 1'b0;
    clk_cycles(3);
    stall_in <= 1'b1;
    clk_cycles(2);
    @(posedge pclk);
    read_expect(IRQ_STATUS, 32'h04);
    write_ok(IRQ_STATUS, 32'h04);
    write_ok(CTRL, 32'h0);
    @(posedge clk);
    stall_in <= 1'b0;
    clk_cycles(3);
    stall_in <= 1'b1;
    clk_cycles(3);
    @(posedge pclk);
    read_expect(IRQ_STATUS, 32'h00);

    // An event in the cycle of its W1C wins
    @(posedge clk);
    irq_hot <= 1'b1;
    @(posedge clk);
    irq_hot <= 1'b0;
    @(posedge pclk);
    inject_hot_on_access = 1'b1;
    write_ok(IRQ_STATUS, 32'h20);
    expect_true("hot event was injected", !inject_hot_on_access);
    read_expect(IRQ_STATUS, 32'h20);
    write_ok(IRQ_STATUS, 32'h20);
    read_expect(IRQ_STATUS, 32'h00);

    // The line follows the enables
    @(posedge clk);
    irq_hot <= 1'b1;
    @(posedge clk);
    irq_hot <= 1'b0;
    @(posedge pclk);
    write_ok(IRQ_ENABLE, 32'h1F);
    pclk_cycles(6);
    expect_true("irq masked", irq === 1'b0);
    write_ok(IRQ_ENABLE, 32'h20);
    pclk_cycles(6);
    expect_true("irq unmasked", irq === 1'b1);
    write_ok(IRQ_STATUS, 32'h20);
    read_reg(IRQ_STATUS, data, slave_error);
  endtask

  // Read TABLE_STATUS and compare it with the expected generation and pending bit
  task automatic expect_table_status(string when, int generation, bit pending);
    logic [31:0] data;
    logic        slave_error;
    read_reg(TABLE_STATUS, data, slave_error);
    expect_value($sformatf("TABLE_STATUS %s", when), data, {23'b0, pending, 4'b0, 4'(generation)});
  endtask

  task automatic pulse_commit();
    @(posedge clk);
    table_commit <= 1'b1;
    @(posedge clk);
    table_commit <= 1'b0;
    @(posedge pclk);
  endtask

  // Shadow table words, APPLY, PENDING and the copy
  task automatic test_table();
    logic [31:0] data;
    logic        slave_error;
    logic [11:0] offset;
    int          generation;
    $display("table: strobes and reserved bits");
    quiet_status();
    generation = model_generation;
    expect_table_status("at start", generation, 1'b0);
    for (int word = 0; word < DATA_WORDS; word++) begin
      read_expect(TABLE_X + 12'(4 * word), model_read(TABLE_X + 12'(4 * word)));
      read_expect(TABLE_Z + 12'(4 * word), model_read(TABLE_Z + 12'(4 * word)));
    end
    for (int word = 0; word < TIME_WORDS; word++) begin
      read_expect(TABLE_TIME + 12'(4 * word), model_read(TABLE_TIME + 12'(4 * word)));
    end
    read_expect(TABLE_CORR, model_read(TABLE_CORR));
    read_reg(TABLE_CORR + 12'h4, data, slave_error);
    expect_true("read past TABLE_CORR refused", slave_error === 1'b1 && data === '0);
    write_refused("write past TABLE_CORR", TABLE_CORR + 12'h4, 32'h1);
    write_ok(TABLE_CORR, 32'hFFFF_FFFF);
    read_expect(TABLE_CORR, TABLE_CORR_FIELDS);
    write_ok(TABLE_CORR, 32'h1234_5607, 4'b0001);
    read_expect(TABLE_CORR, 32'h0000_0007);
    write_ok(TABLE_CORR, 32'hFFFF_FFF0, 4'b1110);
    read_expect(TABLE_CORR, 32'h0000_0007);
    write_ok(TABLE_X + 12'h3C, 32'hFFFF_FFFF);
    read_expect(TABLE_X + 12'h3C, 32'hF);
    write_ok(TABLE_Z + 12'h3C, 32'h1234_5678);
    read_expect(TABLE_Z + 12'h3C, 32'h8);
    for (int lane = 0; lane < 4; lane++) begin
      offset = TABLE_TIME + 12'(4 * $urandom_range(TIME_WORDS - 1));
      write_ok(offset, $urandom, 4'(1 << lane));
      read_reg(offset, data, slave_error);
      offset = TABLE_X + 12'(4 * $urandom_range(DATA_WORDS - 1));
      write_ok(offset, $urandom, 4'(1 << lane));
      read_reg(offset, data, slave_error);
    end
    write_ok(TABLE_Z, 32'hFFFF_FFFF, 4'b0000);
    read_reg(TABLE_Z, data, slave_error);
    write_ok(TABLE_Z + 12'h3C, 32'h0000_0003, 4'b1110);
    read_expect(TABLE_Z + 12'h3C, 32'h8);

    // CTRL reads APPLY as zero
    $display("table: APPLY while disabled copies at once");
    write_ok(CTRL, 32'h4);
    read_expect(CTRL, 32'h0);
    generation++;
    expect_table_status("after APPLY while disabled", generation, 1'b0);
    write_ok(CTRL, 32'h4, 4'b1110);
    expect_table_status("after APPLY without its strobe", generation, 1'b0);
    for (int round = 0; round < 18; round++) begin
      write_ok(TABLE_X + 12'(4 * $urandom_range(DATA_WORDS - 1)), $urandom);
      write_ok(CTRL, 32'h4 | 32'($urandom_range(1)) << 1);
      generation++;
    end
    expect_table_status("after a wrap of the generation", generation % 16, 1'b0);

    // ENABLE and APPLY in one write take the copy before the experiment starts
    $display("table: APPLY while enabled waits for a commit");
    write_ok(TABLE_TIME, 32'h0F1E_2D3C);
    write_ok(CTRL, 32'h5);
    generation++;
    expect_table_status("after ENABLE with APPLY", generation % 16, 1'b0);
    read_expect(CTRL, 32'h1);
    write_ok(TABLE_TIME, 32'h1111_1111);
    write_ok(CTRL, 32'h5);
    expect_table_status("with a copy pending", generation % 16, 1'b1);
    write_refused("table write while pending", TABLE_TIME, 32'h3333_3333);
    write_refused("table write without strobes while pending", TABLE_X, 32'h0, 4'b0000);
    write_refused("Z table write while pending", TABLE_Z + 12'h3C, 32'h5);
    write_refused("TABLE_CORR write while pending", TABLE_CORR, 32'h55);
    read_expect(TABLE_CORR, 32'h0000_0007);
    read_expect(TABLE_TIME, 32'h1111_1111);
    write_ok(CTRL, 32'h5);
    write_ok(CTRL, 32'h7);
    expect_table_status("after APPLY while pending", generation % 16, 1'b1);
    write_ok(ROUND_PERIOD, 32'd90);
    pulse_commit();
    generation++;
    expect_table_status("after the commit", generation % 16, 1'b0);
    write_ok(TABLE_TIME, 32'h4444_4444);
    pulse_commit();
    expect_table_status("after a commit with no copy pending", generation % 16, 1'b0);

    // An APPLY in the cycle of a commit waits for the next commit
    $display("table: APPLY in the cycle of a commit");
    inject_commit_on_access = 1'b1;
    write_ok(CTRL, 32'h5);
    expect_true("commit was injected", !inject_commit_on_access);
    expect_table_status("after APPLY with a commit", generation % 16, 1'b1);
    pulse_commit();
    generation++;
    expect_table_status("after the next commit", generation % 16, 1'b0);

    // A commit in the cycle of an APPLY while pending takes one copy and leaves nothing pending
    write_ok(CTRL, 32'h5);
    inject_commit_on_access = 1'b1;
    write_ok(CTRL, 32'h5);
    generation++;
    expect_table_status("after APPLY while pending with a commit", generation % 16, 1'b0);

    // A table write in the cycle the pending copy is taken is still refused
    write_ok(CTRL, 32'h5);
    inject_commit_on_access = 1'b1;
    write_refused("table write in the cycle of the copy", TABLE_Z, 32'h7777_7777);
    expect_true("commit was injected", !inject_commit_on_access);
    generation++;
    expect_table_status("after a table write with the copy", generation % 16, 1'b0);
    write_ok(TABLE_Z, 32'h7777_7777);

    // Disable takes a pending copy at once
    $display("table: disable with a copy pending");
    write_ok(CTRL, 32'h5);
    expect_table_status("pending before the disable", generation % 16, 1'b1);
    write_ok(CTRL, 32'h0);
    generation++;
    expect_table_status("after the disable", generation % 16, 1'b0);
    write_ok(CTRL, 32'h1);
    write_ok(CTRL, 32'h4);
    generation++;
    expect_table_status("after APPLY with disable", generation % 16, 1'b0);

    // CONFIG writes pulse the expansion request, refused ones do not
    $display("table: CONFIG write requests");
    write_ok(CONFIG, 32'd5);
    write_ok(CONFIG, 32'd5, 4'b0000);
    write_refused("bad distance", CONFIG, 32'd4);
    write_ok(CTRL, 32'h1);
    write_refused("CONFIG while enabled", CONFIG, 32'd7);
    write_ok(CTRL, 32'h0);
    write_ok(CONFIG, 32'd11);
    read_all("table");
  endtask

  // Instance state driven to the units
  task automatic test_state();
    $display("state: run, start and initializing");
    quiet_status();
    write_ok(CTRL, 32'h1);
    clk_cycles(4);
    expect_true("run while enabled", run_out === 1'b1);
    @(posedge clk);
    patch_lost <= 1'b1;
    clk_cycles(2);
    expect_true("run low while lost", run_out === 1'b0);
    write_ok(CTRL, 32'h0);
    @(posedge clk);
    patch_lost <= 1'b0;
    write_ok(CTRL, 32'h1);
    write_ok(CTRL, 32'h1);
    write_ok(CTRL, 32'h0);
  endtask

  // Hold a core reset over an APB write, then access in the first pclk cycle after it
  task automatic test_core_reset(int width_clks);
    logic [31:0] data;
    logic        slave_error;
    int          waited;
    int          refused_at_once = 0;
    $display("core reset: %0d core cycles over an APB write", width_clks);
    write_ok(ROUND_PERIOD, 32'd1000);

    // Leave table words written and a copy pending, which the reset must clear
    write_ok(TABLE_Z + 12'h3C, 32'h0000_0007);
    write_ok(TABLE_TIME + 12'h38, $urandom);
    write_ok(CTRL, 32'h1);
    write_ok(TABLE_X, $urandom);
    write_ok(CTRL, 32'h5);
    expect_table_status("before the core reset", model_generation, 1'b1);

    // Raise the interrupt line so that the core reset has to take it down
    write_ok(IRQ_ENABLE, 32'h20);
    @(posedge clk);
    irq_hot <= 1'b1;
    @(posedge clk);
    irq_hot <= 1'b0;
    pclk_cycles(8);
    expect_true("irq high before the core reset", irq === 1'b1);
    fork
      begin
        apb(1'b1, ROUND_PERIOD, 32'h0000_5A5A, 4'hF, data, slave_error, waited);
        expect_true("write across a core reset ends with PSLVERR", slave_error === 1'b1);
        expect_true("that write was never carried out", pending_performed == 0);
        $display("core reset: in-flight write ended after %0d wait cycles", waited);

        // Accesses while the core is held in reset complete at once
        while (!rst_n && $realtime + 16 * pclk_half < last_core_reset_fall + width_clks * CLK_PERIOD)
        begin
          apb(1'b0, ROUND_PERIOD, '0, '0, data, slave_error, waited);
          expect_true("read in core reset refused", slave_error === 1'b1 && data === '0);
          expect_true("read in core reset completes at once", waited == 0);
          refused_at_once++;
        end
      end
      begin
        @(posedge req);
        @(posedge clk);
        rst_n     <= 1'b0;
        init_done <= '0;
        fork
          begin
            // Allow one core cycle and three pclk cycles for the synchronizer
            #(CLK_PERIOD + 6 * pclk_half);
            while (!rst_n) begin
              expect_true("irq low in core reset after the synchronizer delay", irq === 1'b0);
              @(posedge pclk);
            end
          end
        join_none
        clk_cycles(width_clks);
        expect_true("interrupt low in core reset", irq === 1'b0);
        rst_n <= 1'b1;
      end
    join
    $display("core reset: %0d accesses refused at once during the reset", refused_at_once);

    // The first access after the core reset is refused, a table write included
    @(posedge pclk);
    apb(1'b1, TABLE_X, 32'h5555_5555, 4'hF, data, slave_error, waited);
    expect_true("access in the first pclk cycle after a core reset refused", slave_error === 1'b1);
    pclk_cycles(8);
    clk_cycles(2);
    expect_true("irq stays low after a core reset", irq === 1'b0);
    @(posedge pclk);
    read_expect(ROUND_PERIOD, 32'd80);
    read_expect(ID, ID_VALUE);
    read_expect(TABLE_X, TABLE_RESET);
    read_expect(TABLE_Z + 12'h3C, 32'h2);
    expect_table_status("after the core reset", 0, 1'b0);
    read_all("core reset");
    finish_init();
  endtask

  // An APB reset while the core carries out a write, then an access right after it
  typedef enum int {
    APB_RESET_AS_REQUEST_RISES,
    APB_RESET_AS_CORE_SAMPLES,
    APB_RESET_WHILE_CORE_ANSWERS
  } apb_reset_point_e;

  task automatic test_apb_reset(apb_reset_point_e point);
    logic [31:0] data;
    logic        slave_error;
    int          waited;
    logic [31:0] value;
    int          width;
    value = (model_reg[WINDOW_BUDGET] ^ 32'($urandom_range(1, 16'hFFFF))) & 32'hFFFF;
    width = (2 * pclk_half > CLK_PERIOD) ? 4 : int'($ceil(4 * CLK_PERIOD / (2 * pclk_half))) + 1;
    $display("APB reset: %0d pclk cycles, %s", width, point.name());
    write_ok(IRQ_ENABLE, 32'h20);
    @(posedge clk);
    irq_hot <= 1'b1;
    @(posedge clk);
    irq_hot <= 1'b0;
    pclk_cycles(8);
    expect_true("irq high before the APB reset", irq === 1'b1);

    // Start the write by hand, the master is reset with the bridge
    pending_valid     = 1'b1;
    pending_write     = 1'b1;
    pending_addr      = WINDOW_BUDGET;
    pending_data      = value;
    pending_strb      = 4'hF;
    pending_performed = 0;
    @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = WINDOW_BUDGET;
    pwdata  = value;
    pstrb   = 4'hF;
    @(posedge pclk);
    @(negedge pclk);
    penable = 1'b1;
    case (point)
      APB_RESET_AS_REQUEST_RISES: begin
        presetn = 1'b0;
      end
      APB_RESET_AS_CORE_SAMPLES: begin
        wait (u_regs.u_req_sync.meta_r === 1'b1);
        @(negedge pclk);
        presetn = 1'b0;
      end
      default: begin
        wait (pending_performed == 1);
        @(negedge pclk);
        presetn = 1'b0;
      end
    endcase

    // Drive noise on the bus while in reset
    for (int beat = 0; beat < width; beat++) begin
      @(negedge pclk);
      psel    = $urandom_range(1);
      penable = $urandom_range(1);
      pwrite  = $urandom_range(1);
      paddr   = 12'($urandom);
      pwdata  = $urandom;
      pstrb   = 4'($urandom);
    end
    @(negedge pclk);
    presetn = 1'b1;
    apb(1'b0, WINDOW_BUDGET, '0, '0, data, slave_error, waited, 1'b1);
    expect_true("read in the first pclk cycle after an APB reset accepted", slave_error === 1'b0);
    if (point != APB_RESET_AS_REQUEST_RISES) begin
      expect_value("write across an APB reset landed", data, value);
    end
    expect_true(
        "write landed once or not at all",
        data == value ? model_reg[WINDOW_BUDGET] == value : model_reg[WINDOW_BUDGET] != value);
    $display("APB reset: first access waited %0d cycles, write %s", waited,
             data == value ? "landed" : "was dropped");
    read_all("APB reset");
    pclk_cycles(6);
    expect_true("irq back after the APB reset", irq === 1'b1);
    write_ok(IRQ_STATUS, 32'h20);
  endtask

  // The register file alone ignores a request held across its reset
  logic                  raw_rst_n = 1'b0;
  logic                  raw_req = 1'b0;
  logic                  raw_ack;
  logic [APB_DATA_W-1:0] raw_rdata;
  logic                  raw_error;
  logic [   CYCLE_W-1:0] raw_round_period;
  int                    raw_accesses = 0;

  amb_regs #(
      .INIT_UNITS(1)
  ) u_raw (
      .i_clk                 (clk),
      .i_rst_n               (raw_rst_n),
      .i_req                 (raw_req),
      .i_addr                (ROUND_PERIOD[11:2]),
      .i_write               (1'b1),
      .i_wdata               (32'h0000_0BAD),
      .i_strb                (4'hF),
      .o_ack                 (raw_ack),
      .o_rdata               (raw_rdata),
      .o_error               (raw_error),
      .o_core_ready          (),
      .o_irq                 (),
      .i_init_done           (1'b1),
      .o_enable              (),
      .o_run                 (),
      .o_start               (),
      .o_initializing        (),
      .o_distance            (),
      .o_init_basis          (),
      .o_round_period        (raw_round_period),
      .o_round_timeout       (),
      .o_start_timeout       (),
      .o_link_limit          (),
      .o_window_budget       (),
      .o_cluster_cap         (),
      .o_hot_threshold       (),
      .o_stall_depth_rise    (),
      .o_stall_depth_release (),
      .o_stall_time          (),
      .o_throttle_rise       (),
      .o_throttle_release    (),
      .o_grant_spacing       (),
      .o_rate_hyst           (),
      .o_avg_shift           (),
      .i_patch_lost          (1'b0),
      .i_lost_cause          ('0),
      .i_stall               (1'b0),
      .i_stall_reason        (STALL_NONE),
      .i_throttle_level      ('0),
      .i_depth               ('0),
      .i_peak_depth          ('0),
      .i_commit_any          (1'b0),
      .i_commit_round        ('0),
      .i_final_valid         (1'b0),
      .i_final_basis         (BASIS_Z),
      .i_final_outcome       (1'b0),
      .i_final_raw           (1'b0),
      .i_avg_decode          ('0),
      .i_max_decode          ('0),
      .i_done                (1'b0),
      .i_irq_hot             (1'b0),
      .i_count_frames_ok     (1'b0),
      .i_count_crc_errors    (1'b0),
      .i_count_length_errors (1'b0),
      .i_count_header_errors (1'b0),
      .i_count_duplicates    (1'b0),
      .i_count_late_frames   (1'b0),
      .i_count_gap_rounds    (1'b0),
      .i_count_timeout_rounds(1'b0),
      .i_count_windows       (1'b0),
      .i_count_grants        (1'b0),
      .i_count_ff_requests   (1'b0),
      .o_config_write        (),
      .o_shadow              (),
      .o_table_pending       (),
      .i_table_copy          (1'b0),
      .i_table_generation    ('0)
  );

  always @(posedge clk) begin
    if (raw_rst_n && u_raw.access) begin
      raw_accesses++;
    end
  end

  task automatic test_held_request();
    $display("held request: a request high across a core reset is ignored");
    @(posedge clk);
    raw_rst_n <= 1'b0;
    raw_req   <= 1'b1;
    clk_cycles(6);
    raw_rst_n <= 1'b1;
    clk_cycles(20);
    expect_true("held request ignored", raw_accesses == 0 && raw_ack === 1'b0);
    expect_true("held write not carried out", raw_round_period == 16'd80);
    raw_req <= 1'b0;
    clk_cycles(4);
    raw_req <= 1'b1;
    clk_cycles(6);
    expect_true("fresh request carried out once", raw_accesses == 1 && raw_ack === 1'b1);
    expect_true("fresh write landed", raw_round_period == 16'h0BAD);
    raw_req <= 1'b0;
    clk_cycles(4);
    expect_true("acknowledge fell with the request", raw_ack === 1'b0);

    // A request raised two cycles after the reset is taken
    raw_rst_n <= 1'b0;
    clk_cycles(6);
    raw_rst_n <= 1'b1;
    clk_cycles(2);
    raw_req <= 1'b1;
    clk_cycles(6);
    expect_true("request after the reset carried out", raw_accesses == 2);
    raw_req <= 1'b0;
  endtask

  // Random traffic against the model with events in the background
  task automatic test_random(int count);
    logic [31:0] data;
    logic        slave_error;
    logic [11:0] offset;
    bit          busy = 1'b1;
    $display("random: %0d transfers with unit events and window commits", count);
    fork
      begin
        while (busy) begin
          @(posedge clk);
          count_pulse    <= ($urandom_range(3) == 0) ? COUNTERS'($urandom) : '0;
          overflow_pulse <= ($urandom_range(5) == 0) ? STAB_TYPES'($urandom) : '0;
          irq_hot        <= ($urandom_range(20) == 0);
          table_commit   <= ($urandom_range(50) == 0);
          if ($urandom_range(30) == 0) begin
            patch_lost     <= $urandom_range(1);
            done           <= $urandom_range(1);
            stall_in       <= $urandom_range(1);
            throttle_level <= THROTTLE_W'($urandom_range(4));
            stall_reason   <= stall_reason_e'($urandom_range(6));
            depth          <= DEPTH_W'($urandom);
            commit_any     <= $urandom_range(1);
            commit_round   <= $urandom;
          end
          if ($urandom_range(400) == 0) begin
            init_done <= INIT_UNITS'($urandom);
          end else if ($urandom_range(40) == 0) begin
            init_done <= '1;
          end
        end
        count_pulse    <= '0;
        overflow_pulse <= '0;
        irq_hot        <= 1'b0;
        table_commit   <= 1'b0;
        init_done      <= '1;
      end
      begin
        for (int beat = 0; beat < count; beat++) begin
          offset = ($urandom_range(9) == 0) ? 12'($urandom) :
              reg_map[$urandom_range(reg_map.size()-1)].offset;
          if ($urandom_range(19) == 0) begin
            offset = CTRL;
          end
          if ($urandom_range(1)) begin
            write_reg(offset, ($urandom_range(3) == 0) ? 32'(2 * $urandom_range(7) + 1) : $urandom,
                      4'($urandom), slave_error);
          end else begin
            read_reg(offset, data, slave_error);
          end
          if ($urandom_range(4) == 0) begin
            pclk_cycles($urandom_range(5));
          end
        end
        busy = 1'b0;
      end
    join
    clk_cycles(4);
    @(posedge pclk);
    read_all("random");
    $display("random: %0d table copies, generation %0d", model_copies, model_generation);
  endtask

  // Compare the register map of the software header with the specification's
  function automatic logic [31:0] read_fields(logic [11:0] offset);
    case (offset)
      STATUS:        return 32'h0000_0FFF;
      LOST_CAUSE:    return 32'h0000_001F;
      QUEUE_DEPTH:   return 32'h01FF_01FF;
      FINAL_OUTCOME: return 32'h0000_000F;
      DECODE_TIME:   return 32'hFFFF_FFFF;
      CTRL:          return 32'h0000_0007;
      TABLE_STATUS:  return 32'h0000_010F;
      default:       return reg_by_offset[offset].mask;
    endcase
  endfunction

  task automatic test_header(string path);
    int    handle;
    int    compared;
    string line;
    bit    seen     [logic [11:0]];
    handle   = $fopen(path, "r");
    compared = 0;
    if (handle == 0) begin
      fail($sformatf("cannot open the header map %s", path));
      return;
    end
    while ($fgets(
        line, handle
    ) > 0) begin
      logic      [11:0] offset;
      string            name;
      string            access_text;
      string            reset_text;
      string            mask_text;
      logic      [31:0] value;
      reg_info_t        info;
      if ($sscanf(
              line, "reg %h %s %s %s %s", offset, name, access_text, reset_text, mask_text
          ) != 5) begin
        fail($sformatf("header map line unread: %s", line));
        continue;
      end
      if (!reg_by_offset.exists(offset)) begin
        fail($sformatf("header names %s at unmapped offset %h", name, offset));
        continue;
      end
      info         = reg_by_offset[offset];
      seen[offset] = 1'b1;
      compared++;

      expect_true($sformatf("header name at %h is %s, not %s", offset, info.name, name),
                  name == info.name);
      expect_true($sformatf("header access of %s", name),
                  access_text == (info.access == ACCESS_RO ? "RO" :
                                  info.access == ACCESS_RW ? "RW" : "W1C"));
      if (reset_text == "-") begin
        expect_true($sformatf("header gives the reset value of writable %s", name),
                    info.access == ACCESS_RO);
      end else begin
        void'($sscanf(reset_text, "%h", value));
        expect_true($sformatf("header reset value of %s known to the map", name), info.fixed);
        expect_value($sformatf("header reset value of %s", name), value, info.reset);
      end
      if (mask_text != "-") begin
        void'($sscanf(mask_text, "%h", value));
        expect_value($sformatf("header fields of %s", name), value, read_fields(offset));
      end
    end
    $fclose(handle);
    foreach (reg_map[index]) begin
      expect_true($sformatf("header has %s", reg_map[index].name), seen.exists(reg_map[index].offset
                  ));
    end
    $display("header: %0d registers compared with the register map", compared);
  endtask

  initial begin
    int    pclk_ps;
    int    random_count;
    string header_path;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    if ($value$plusargs("pclk_ps=%d", pclk_ps)) begin
      pclk_half = pclk_ps * 0.5ps;
    end
    if (!$value$plusargs("transfers=%d", random_count)) begin
      random_count = 3000;
    end
    build_map();
    $display("regs: test %s, pclk period %0.2f ns, core period %0.2f ns", test_name,
             2 * pclk_half / 1ns, CLK_PERIOD / 1ns);

    // Both resets, core longer
    repeat (6) @(posedge pclk);
    presetn <= 1'b1;
    clk_cycles(4);
    rst_n <= 1'b1;
    clk_cycles(2);
    pclk_cycles(8);

    test_access();
    if (test_name == "errors" || test_name == "all") begin
      test_errors();
    end
    if (test_name == "counters" || test_name == "all") begin
      test_counters();
    end
    if (test_name == "table" || test_name == "all") begin
      test_table();
    end
    if (test_name == "irq" || test_name == "all") begin
      test_irq();
      test_state();
    end
    if (test_name == "resets" || test_name == "all") begin
      test_core_reset(int'($ceil(
                      4 * ((2 * pclk_half > CLK_PERIOD) ? 2 * pclk_half : CLK_PERIOD) / CLK_PERIOD
                      )));
      test_core_reset(200);
      test_apb_reset(APB_RESET_WHILE_CORE_ANSWERS);
      test_apb_reset(APB_RESET_AS_CORE_SAMPLES);
      test_apb_reset(APB_RESET_AS_REQUEST_RISES);
      test_held_request();
    end
    if (test_name == "header" || $value$plusargs("header_map=%s", header_path)) begin
      if (!$value$plusargs("header_map=%s", header_path)) begin
        fail("+header_map= is required");
      end else begin
        test_header(header_path);
      end
    end
    if (test_name == "random" || test_name == "all") begin
      test_random(random_count);
    end

    pclk_cycles(4);
    $display("regs: %0d checks, %0d transfers, %0d refused by the bridge, longest wait %0d pclk",
             checks, transfers, bridge_errors, longest_wait);
    if (errors == 0 && checks > 1000) begin
      $display("PASS: regs %s", test_name);
    end else begin
      $display("FAIL: regs %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
