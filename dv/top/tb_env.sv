// Testbench environment of one instance

module tb_env
  import tb_pkg::*;
#(
    parameter string PREFIX         = "",
    parameter real   PCLK_PERIOD_NS = 40.0,
    parameter real   CLK_PERIOD_NS  = 12.5
) (
    input  logic clk,
    input  logic pclk,
    input  logic presetn,
    output logic rst_n,
    output logic apb_reset_req,

    // Syndrome stream
    output logic        s_tvalid,
    input  logic        s_tready,
    output logic [31:0] s_tdata,
    output logic        s_tlast,

    // Sequencer
    output logic        tinj_req,
    input  logic        tinj_grant,
    input  logic [ 2:0] throttle_level,
    input  logic        stall,
    input  logic [ 2:0] stall_reason,
    input  logic        patch_lost,
    output logic        ff_req_valid,
    input  logic        ff_req_ready,
    output logic [31:0] ff_req_round,
    output logic        ff_req_basis,
    output logic        ff_req_raw,
    output logic [ 7:0] ff_req_tag,
    input  logic        ff_rsp_valid,
    output logic        ff_rsp_ready,
    input  logic [ 7:0] ff_rsp_tag,
    input  logic        ff_rsp_outcome,
    input  logic [ 1:0] ff_rsp_status,

    // Trace
    input logic        trace_x_valid,
    input logic [ 1:0] trace_x_kind,
    input logic [31:0] trace_x_round,
    input logic [ 6:0] trace_x_index,
    input logic [ 3:0] trace_x_gen,
    input logic [ 1:0] trace_x_marks,
    input logic        trace_z_valid,
    input logic [ 1:0] trace_z_kind,
    input logic [31:0] trace_z_round,
    input logic [ 6:0] trace_z_index,
    input logic [ 3:0] trace_z_gen,
    input logic [ 1:0] trace_z_marks,

    // Interrupt and the instance's view of the APB bus
    input logic irq,
    input logic bus_pready,
    input logic bus_pslverr,

    // Port of the shared APB master
    output logic        apb_req,
    output logic        apb_write,
    output logic [11:0] apb_addr,
    output logic [31:0] apb_wdata,
    output logic [ 3:0] apb_strb,
    output logic [ 1:0] apb_start,
    input  logic        apb_done,
    input  logic [31:0] apb_rdata,
    input  logic        apb_slverr,
    input  logic        apb_aborted,
    input  logic        apb_in_access,

    output logic finished
);

  localparam int STRICT_CYCLES = 100;
  localparam int READY_POLLS = 400;

  string         name;
  longint        cycle = 0;
  int            frames_sent;

  // Test and experiment settings
  string         scenario = "plain";
  logic          enable_during_init = 1'b0;
  int            experiments = 0;
  longint        cfg                       [string];
  logic   [11:0] write_addr                [          $];
  logic   [31:0] write_data                [          $];
  logic   [11:0] check_addr                [          $];
  logic   [31:0] check_value               [          $];
  logic   [31:0] check_mask                [          $];
  string         check_name                [          $];

  // Reset monitor
  longint        last_reset_edge = -1;
  longint        reset_start = 0;
  logic          disabled_phase = 1'b0;

  // Measurements
  longint        origin = 0;
  longint        last_decode_max = -1;
  logic          budget_chained = 1'b0;
  longint        depth_estimate = 0;
  longint        cross_cycle = -1;
  longint        level_cycle = -1;
  longint        early_level_cycle = -1;
  longint        release_cycle = -1;
  longint        return_cycle = -1;
  longint        level_falls               [          $];
  logic          level_up = 1'b0;
  longint        burst_end_cycle = -1;
  int            poll_peak = 0;
  longint        poll_cycle                [          $];
  int            poll_depth_value          [          $];
  logic          measuring = 1'b0;
  longint        throttle_rise = 64;
  int            burst_end_round = -1;
  logic          polling = 1'b0;
  int            stall_reasons             [          8];

  // Register pairs read back to back, DECODE_TIME read after every commit, and the budget
  // written in mid-run
  logic          pair_busy = 1'b0;
  int            pair_reads                [string];
  int            pair_depth_max = 0;
  int            pair_peak_last = 0;
  logic          commit_busy = 1'b0;
  int            commit_read_window        [          $];
  longint        commit_read_start         [          $];
  longint        commit_read_end           [          $];
  logic   [31:0] commit_read_value         [          $];
  longint        budget_write_start = -1;
  longint        budget_write_end = -1;
  int            budget_window = -1;

  // Figures pooled over the draws of a test
  longint        pooled_decode             [          2] [          $];
  longint        pooled_latency            [          $];
  int            draws_measured = 0;
  int            draws_met = 0;
  int            draws_lost = 0;
  int            draws_peak_missed = 0;
  int            draws_release_missed = 0;
  int            draws_peak_max = 0;
  real           draws_release_max = 0.0;

  // Patch lost and link start
  logic          lost_watch = 1'b0;
  logic          link_watch = 1'b0;
  longint        lost_cycle = -1;
  string         lost_failure = "";
  logic          lost_read_done = 1'b0;
  int            frames_at_loss = 0;
  logic   [31:0] frames_ok_at_loss = '0;
  logic          enable_watch = 1'b0;
  longint        enable_cycle = -1;
  longint        first_frame_cycle = -1;
  longint        link_release_cycle = -1;
  longint        no_link_cycles = 0;
  longint        held_request_cycles = 0;
  string         link_failure = "";

  // Disable sweep over one window's trace, with cycles counted from the enable
  logic          sweep_calibrate = 1'b0;
  longint        sweep_first = -1;
  longint        sweep_end = -1;
  longint        sweep_latency = 12;
  int            sweep_target = 0;
  int            sweep_pass = 0;
  int            sweep_shift = 0;
  int            sweep_nudge = 0;
  longint        sweep_offset = 0;
  int            sweep_low = 0;
  int            sweep_high = 0;
  int            sweep_limit = 0;
  int            sweep_step = 1;
  longint        sweep_previous = -1;
  bit            sweep_hit                 [int];
  int            sweep_tries               [int];
  logic          disable_watch = 1'b0;
  longint        disable_effect = -1;

  // Calibration tables: the words of each numbered table, the shadow as written,
  // the copies taken and the table actions of the experiment
  logic   [31:0] table_words               [int]         [TABLE_WORDS];
  logic   [31:0] shadow_words              [TABLE_WORDS];
  int            shadow_table = 0;
  int            generation = 0;
  logic          ctrl_enable = 1'b0;
  int            dump_fd = 0;
  string         action_when               [          $];
  longint        action_at_value           [          $];
  string         action_name               [          $];
  int            action_arg                [          $] [          3];
  int            action_next = 0;
  logic          actions_done = 1'b1;
  logic          actions_stop = 1'b0;

  tb_readout #(
      .NAME($sformatf("%sreadout", PREFIX))
  ) readout (
      .clk        (clk),
      .cycle      (cycle),
      .tvalid     (s_tvalid),
      .tready     (s_tready),
      .tdata      (s_tdata),
      .tlast      (s_tlast),
      .frames_sent(frames_sent)
  );

  tb_sequencer #(
      .NAME($sformatf("%ssequencer", PREFIX))
  ) sequencer (
      .clk           (clk),
      .cycle         (cycle),
      .frames_sent   (frames_sent),
      .tinj_req      (tinj_req),
      .tinj_grant    (tinj_grant),
      .throttle_level(throttle_level),
      .stall         (stall),
      .stall_reason  (stall_reason),
      .ff_req_valid  (ff_req_valid),
      .ff_req_ready  (ff_req_ready),
      .ff_req_round  (ff_req_round),
      .ff_req_basis  (ff_req_basis),
      .ff_req_raw    (ff_req_raw),
      .ff_req_tag    (ff_req_tag),
      .ff_rsp_valid  (ff_rsp_valid),
      .ff_rsp_ready  (ff_rsp_ready),
      .ff_rsp_tag    (ff_rsp_tag),
      .ff_rsp_outcome(ff_rsp_outcome),
      .ff_rsp_status (ff_rsp_status)
  );

  tb_scoreboard #(
      .NAME($sformatf("%sscoreboard", PREFIX))
  ) scoreboard (
      .clk          (clk),
      .cycle        (cycle),
      .trace_x_valid(trace_x_valid),
      .trace_x_kind (trace_x_kind),
      .trace_x_round(trace_x_round),
      .trace_x_index(trace_x_index),
      .trace_x_gen  (trace_x_gen),
      .trace_x_marks(trace_x_marks),
      .trace_z_valid(trace_z_valid),
      .trace_z_kind (trace_z_kind),
      .trace_z_round(trace_z_round),
      .trace_z_index(trace_z_index),
      .trace_z_gen  (trace_z_gen),
      .trace_z_marks(trace_z_marks)
  );

  initial begin
    name          = (PREFIX == "") ? "env" : PREFIX.substr(0, PREFIX.len() - 2);
    rst_n         = 1'b0;
    apb_reset_req = 1'b0;
    apb_req       = 1'b0;
    apb_write     = 1'b0;
    apb_addr      = '0;
    apb_wdata     = '0;
    apb_strb      = '0;
    apb_start     = START_NOW;
    finished      = 1'b0;
    foreach (stall_reasons[k]) stall_reasons[k] = 0;
    foreach (shadow_words[k]) shadow_words[k] = table_reset_word(k);
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Register access

  // Take turns on the port in the order of arrival, because a poll can run back to back beside
  // the other accesses of an experiment
  int apb_ticket = 0;
  int apb_serving = 0;

  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobes, input logic [1:0] start,
                            output logic [31:0] read_data, output logic slverr,
                            output logic aborted);
    int turn;
    turn = apb_ticket++;
    wait (apb_serving == turn);
    apb_write = write;
    apb_addr  = address;
    apb_wdata = data;
    apb_strb  = strobes;
    apb_start = start;
    apb_req   = 1'b1;
    wait (apb_done === 1'b1);
    read_data = apb_rdata;
    slverr    = apb_slverr;
    aborted   = apb_aborted;
    apb_req   = 1'b0;
    wait (apb_done === 1'b0);
    apb_serving++;
  endtask

  task automatic write_reg(logic [11:0] address, logic [31:0] data, logic [3:0] strobes = 4'hF,
                           logic expect_error = 1'b0);
    logic [31:0] unused;
    logic        slverr;
    logic        aborted;
    apb_access(1'b1, address, data, strobes, START_NOW, unused, slverr, aborted);
    if (aborted || slverr !== expect_error) begin
      error(name, $sformatf(
            "write 0x%08h to 0x%03h: PSLVERR %0b, expected %0b%s",
            data,
            address,
            slverr,
            expect_error,
            aborted ? " (aborted)" : ""
            ));
    end
  endtask

  task automatic read_reg(logic [11:0] address, output logic [31:0] data);
    logic slverr;
    logic aborted;
    apb_access(1'b0, address, 32'd0, 4'h0, START_NOW, data, slverr, aborted);
    if (aborted || slverr !== 1'b0) begin
      error(name, $sformatf(
            "read of 0x%03h: PSLVERR %0b%s", address, slverr, aborted ? " (aborted)" : ""));
    end
  endtask

  task automatic check_reg(logic [11:0] address, logic [31:0] expected, logic [31:0] mask,
                           string what);
    logic [31:0] data;
    read_reg(address, data);
    if ((data & mask) !== (expected & mask)) begin
      error(name, $sformatf(
            "%s (0x%03h) reads 0x%08h, expected 0x%08h under mask 0x%08h",
            what,
            address,
            data,
            expected,
            mask
            ));
    end
  endtask

  // Poll STATUS until the core answers and its initialization pass has ended
  task automatic wait_ready(logic try_enable = 1'b0);
    logic [31:0] data;
    logic        slverr;
    logic        aborted;
    logic        tried;
    tried = 1'b0;
    for (int poll = 0; poll < READY_POLLS; poll++) begin
      apb_access(1'b0, REG_STATUS, 32'd0, 4'h0, START_NOW, data, slverr, aborted);
      if (!aborted && !slverr && data[STATUS_INITIALIZING] && try_enable && !tried) begin
        $display("[%s] cycle %0d: setting CTRL.ENABLE during the initialization pass", name, cycle);
        write_reg(REG_CTRL, 32'h1, 4'hF, 1'b1);
        tried = 1'b1;
      end
      if (!aborted && !slverr && !data[STATUS_INITIALIZING]) begin
        $display("[%s] core ready at cycle %0d", name, cycle);
        if (try_enable && !tried) begin
          error(name,
                "the initialization pass was never seen, so enabling during it was not tried");
        end
        if (data[STATUS_ENABLED])
          error(name, "instance enabled by a write during the initialization pass");
        return;
      end
    end
    error(name, $sformatf("core not ready after %0d STATUS reads", READY_POLLS));
  endtask

  task automatic check_reset_registers();
    for (int k = 0; k < RESET_VALUES; k++) begin
      check_reg(RESET_ADDR[k], RESET_DATA[k], 32'hFFFF_FFFF, "reset value");
    end
    check_reg(REG_STATUS, 32'h0000_00A0, 32'h0000_0FFF, "STATUS after reset");
    check_reg(REG_IRQ_ENABLE, 32'd0, 32'hFFFF_FFFF, "IRQ_ENABLE after reset");
    for (logic [11:0] address = REG_FRAMES_OK; address <= REG_FF_REQUESTS; address += 12'd4) begin
      check_reg(address, 32'd0, 32'hFFFF_FFFF, "counter after reset");
    end
    check_reg(REG_MARK_OVERFLOWS, 32'd0, 32'hFFFF_FFFF, "MARK_OVERFLOWS after reset");
    check_reg(REG_TABLE_STATUS, 32'd0, 32'hFFFF_FFFF, "TABLE_STATUS after reset");
    for (int k = 0; k < TABLE_WORDS; k++) begin
      check_reg(table_address(k), table_reset_word(k), 32'hFFFF_FFFF, "table word after reset");
    end
  endtask

  // Calibration table

  // Forget the tables and copies, as a core reset does
  function automatic void table_reset();
    foreach (shadow_words[k]) shadow_words[k] = table_reset_word(k);
    shadow_table = 0;
    generation   = 0;
    if (dump_fd != 0) $fdisplay(dump_fd, "R %0d", cycle);
  endfunction

  // Tables: T number, then the 48 words in hex
  task automatic read_tables(string path);
    int    fd;
    int    code;
    string tag;
    int    number;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    forever begin
      code = $fscanf(fd, "%s %d", tag, number);
      if (code != 2 || tag != "T") break;
      for (int k = 0; k < TABLE_WORDS; k++) begin
        code = $fscanf(fd, "%h", table_words[number][k]);
        if (code != 1) error(name, $sformatf("%s: table %0d is short", path, number));
      end
    end
    $fclose(fd);
    $display("[%s] %0d calibration tables loaded", name, table_words.num());
  endtask

  // Write the words of a table that differ from the shadow
  task automatic write_table(int number);
    int written;
    if (!table_words.exists(number)) begin
      error(name, $sformatf("table %0d was never loaded", number));
      return;
    end
    written = 0;
    for (int k = 0; k < TABLE_WORDS; k++) begin
      if (table_words[number][k] !== shadow_words[k]) begin
        write_reg(table_address(k), table_words[number][k]);
        shadow_words[k] = table_words[number][k] & table_mask(k);
        written++;
      end
    end
    shadow_table = number;
    if (dump_fd != 0) $fdisplay(dump_fd, "W %0d %0d", cycle, number);
    $display("[%s] cycle %0d: table %0d in the shadow, %0d words written", name, cycle, number,
             written);
  endtask

  task automatic check_shadow(string what);
    for (int k = 0; k < TABLE_WORDS; k++) begin
      check_reg(table_address(k), shadow_words[k], 32'hFFFF_FFFF, what);
    end
  endtask

  // Write CTRL and note a table copy. A copy requested while disabled is taken at once.
  task automatic write_ctrl(logic [31:0] value, logic expect_error = 1'b0);
    logic was_enabled;
    was_enabled = ctrl_enable;
    if (value[CTRL_APPLY] && !expect_error && dump_fd != 0) begin
      $fdisplay(dump_fd, "A %0d %0d %0d", cycle, shadow_table, was_enabled);
    end
    write_reg(REG_CTRL, value, 4'hF, expect_error);
    if (expect_error) return;
    if (value[CTRL_APPLY] && dump_fd != 0) $fdisplay(dump_fd, "P %0d", cycle);
    ctrl_enable = value[CTRL_ENABLE];
    if (value[CTRL_APPLY]) begin
      generation = (generation + 1) % 16;
      $display("[%s] cycle %0d: APPLY of table %0d as generation %0d%s", name, cycle, shadow_table,
               generation, was_enabled ? ", copied at a window commit" : ", copied at once");
    end
  endtask

  task automatic apply_table();
    write_ctrl((32'(ctrl_enable) << CTRL_ENABLE) | (32'd1 << CTRL_APPLY));
  endtask

  task automatic check_table_status(int expect_generation, int expect_pending, string what);
    logic [31:0] data;
    read_reg(REG_TABLE_STATUS, data);
    if (expect_generation == -2) expect_generation = generation;
    if ((expect_generation >= 0 && data[3:0] !== 4'(expect_generation))
        || (expect_pending >= 0 && data[TABLE_PENDING] !== expect_pending[0])
        || (data & ~32'h0000_010F) !== 32'd0) begin
      error(name, $sformatf(
            "TABLE_STATUS %s reads 0x%08h, expected GENERATION %0d PENDING %0d",
            what,
            data,
            expect_generation,
            expect_pending
            ));
    end
  endtask

  // Poll TABLE_STATUS until no copy is pending
  task automatic wait_copied();
    logic [31:0] data;
    for (int poll = 0; poll < 2000; poll++) begin
      read_reg(REG_TABLE_STATUS, data);
      if (!data[TABLE_PENDING]) return;
      repeat (20) @(posedge clk);
    end
    error(name, "a table copy stayed pending for 2000 polls");
  endtask

  // A shadow write while a copy is pending completes with PSLVERR and changes nothing
  task automatic refused_write(int number, int word, logic [3:0] strobes);
    write_reg(table_address(word), table_words[number][word], strobes, 1'b1);
    check_reg(table_address(word), shadow_words[word], 32'hFFFF_FFFF,
              "table word after a write refused while a copy is pending");
  endtask

  // Write a table word with byte strobes and keep the shadow in step
  task automatic strobe_write(int number, int word, logic [3:0] strobes);
    logic [31:0] merged;
    merged = shadow_words[word];
    for (int b = 0; b < 4; b++) begin
      if (strobes[b]) merged[8*b+:8] = table_words[number][word][8*b+:8];
    end
    write_reg(table_address(word), table_words[number][word], strobes);
    shadow_words[word] = merged & table_mask(word);
    check_reg(table_address(word), shadow_words[word], 32'hFFFF_FFFF,
              "table word after a write with byte strobes");
  endtask

  // Actions: when, its value, action, three arguments
  task automatic read_actions(string path);
    int     fd;
    int     code;
    string  when;
    string  what;
    longint value;
    int     args  [3];
    action_when.delete();
    action_at_value.delete();
    action_name.delete();
    action_arg.delete();
    action_next = 0;
    fd          = $fopen(path, "r");
    if (fd == 0) return;
    forever begin
      code = $fscanf(fd, "%s %d %s %d %d %d", when, value, what, args[0], args[1], args[2]);
      if (code != 6) break;
      action_when.push_back(when);
      action_at_value.push_back(value);
      action_name.push_back(what);
      action_arg.push_back(args);
    end
    $fclose(fd);
  endtask

  task automatic do_action(int k);
    int a[3];
    a = action_arg[k];
    $display("[%s] cycle %0d: action %s %0d %s %0d %0d %0d", name, cycle, action_when[k],
             action_at_value[k], action_name[k], a[0], a[1], a[2]);
    case (action_name[k])
      "table":   write_table(a[0]);
      "apply":   apply_table();
      "status":  check_table_status(a[0], a[1], $sformatf("at action %0d", k));
      "idle":    wait_copied();
      "refused": refused_write(a[0], a[1], 4'(a[2]));
      "strobe":  strobe_write(a[0], a[1], 4'(a[2]));
      "shadow":  check_shadow("table word read back");
      "config":  write_reg(REG_CONFIG, 32'(a[0]) | (32'(a[1]) << 4), 4'hF, a[2] != 0);
      "ctrl": begin
        if (a[0] % 2 == 1) disabled_phase = 1'b0;
        write_ctrl(32'(a[0]), a[1] != 0);
      end
      "repeat": begin
        // APPLY while a copy is pending has no further effect
        write_reg(REG_CTRL, (32'(ctrl_enable) << CTRL_ENABLE) | (32'd1 << CTRL_APPLY));
      end
      "reserved": begin
        write_reg(table_address(a[0]), ~table_mask(a[0]) | shadow_words[a[0]]);
        check_reg(table_address(a[0]), shadow_words[a[0]], 32'hFFFF_FFFF,
                  "table word after a write to its reserved bits");
      end
      "wait":    repeat (a[0]) @(posedge clk);
      "budget": begin
        budget_window      = windows_both();
        budget_write_start = cycle;
        write_reg(REG_WINDOW_BUDGET, 32'(a[0]));
        budget_write_end = cycle;
        $display("[%s] cycle %0d: WINDOW_BUDGET %0d written from cycle %0d, window %0d in progress",
                 name, cycle, a[0], budget_write_start, budget_window);
      end
      "reset": begin
        pulse_core_reset(a[0]);
        table_reset();
        wait_ready();
        check_reset_registers();
        ctrl_enable = 1'b0;
      end
      default:   error(name, $sformatf("unknown action %s", action_name[k]));
    endcase
  endtask

  // Run the actions of one phase in order, each once its condition holds
  task automatic run_actions(string phase);
    while (action_next < action_when.size()) begin
      string  when;
      longint value;
      when  = action_when[action_next];
      value = action_at_value[action_next];
      if (phase == "start" && when != "start") break;
      if (phase == "run" && (when == "start" || when == "end")) break;
      if (phase == "end" && when != "end") break;
      if (when == "frame") wait (readout.frames_sent >= value || actions_stop);
      else if (when == "cycle") wait (cycle >= origin + value || actions_stop);
      else if (when == "window") begin
        wait ((scoreboard.windows_seen[0] >= value && scoreboard.windows_seen[1] >= value)
              || actions_stop);
      end else if (when == "lost") wait (patch_lost === 1'b1 || actions_stop);
      else if (when == "final") begin
        wait ((scoreboard.final_seen[0] && scoreboard.final_seen[1]) || actions_stop);
      end
      if (actions_stop) break;
      do_action(action_next);
      action_next++;
    end
    if (phase == "run") actions_done = 1'b1;
  endtask

  // Reset and idle outputs

  // Report a run of equal failures once
  string idle_failure = "";

  function automatic void check_idle(string phase, logic in_reset, logic initializing);
    string text;
    text = "";
    if ((in_reset || initializing) && s_tready !== 1'b0) text = {text, " tready"};
    if (in_reset && ff_req_ready !== 1'b0) text = {text, " ff_req_ready"};
    if (tinj_grant !== 1'b0) text = {text, " grant"};
    if (ff_rsp_valid !== 1'b0) text = {text, " ff_rsp_valid"};
    if (trace_x_valid !== 1'b0 || trace_z_valid !== 1'b0) text = {text, " trace_valid"};
    if (stall !== 1'b1 || stall_reason !== REASON_DISABLED) begin
      text = {text, $sformatf(" stall %0b reason %0d", stall, stall_reason)};
    end
    if (patch_lost !== 1'b0) text = {text, " patch_lost"};
    if (text != "" && text != idle_failure) begin
      error(name, $sformatf("cycle %0d %s:%s", cycle, phase, text));
    end
    idle_failure = text;
  endfunction

  // Outputs are checked from the cycle after the first reset edge
  always @(posedge clk) begin
    if (last_reset_edge >= 0 && cycle - last_reset_edge == 1 && !rst_n) begin
      check_idle("in core reset", 1'b1, 1'b1);
    end else if (last_reset_edge >= 0 && cycle - last_reset_edge <= STRICT_CYCLES) begin
      check_idle("after core reset", cycle - last_reset_edge == 1, 1'b1);
    end else if (disabled_phase) begin
      check_idle("while disabled", 1'b0, 1'b0);
    end else begin
      idle_failure = "";
    end
    if (!rst_n) last_reset_edge = cycle;
  end

  task automatic pulse_core_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Stimulus files

  task automatic read_config(string path);
    int            fd;
    int            code;
    string         key;
    longint        value;
    logic   [31:0] address;
    logic   [31:0] data;
    logic   [31:0] mask;
    string         label;
    cfg.delete();
    write_addr.delete();
    write_data.delete();
    check_addr.delete();
    check_value.delete();
    check_mask.delete();
    check_name.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error(name, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", key);
      if (code != 1) break;
      if (key == "write") begin
        code = $fscanf(fd, "%h %h", address, data);
        write_addr.push_back(address[11:0]);
        write_data.push_back(data);
      end else if (key == "check") begin
        code = $fscanf(fd, "%h %h %h %s", address, data, mask, label);
        check_addr.push_back(address[11:0]);
        check_value.push_back(data);
        check_mask.push_back(mask);
        check_name.push_back(label);
      end else begin
        code     = $fscanf(fd, "%d", value);
        cfg[key] = value;
      end
    end
    $fclose(fd);
  endtask

  function automatic longint setting(string key, longint fallback);
    return cfg.exists(key) ? cfg[key] : fallback;
  endfunction

  // Draw of the experiment on its FIGURE lines, in the tests that pool several draws
  function automatic string draw_field();
    return cfg.exists("draw") ? $sformatf(" draw=%0d", cfg["draw"]) : "";
  endfunction

  task automatic read_test(string path);
    int    fd;
    int    code;
    string key;
    string value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error(name, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%s %s", key, value);
      if (code != 2) break;
      if (key == "scenario") scenario = value;
      if (key == "experiments") experiments = value.atoi();
      if (key == "enable_during_init") enable_during_init = value.atoi() != 0;
      if (key == "dump" && value.atoi() != 0) begin
        dump_fd            = $fopen({PREFIX, "calib.dump"}, "w");
        scoreboard.dump_fd = dump_fd;
        sequencer.dump_fd  = dump_fd;
      end
    end
    $fclose(fd);
  endtask

  // Wait until a decoder's pass probe has been in a phase for some cycles
  task automatic wait_phase(int probe, int phase, int since, longint limit);
    longint start;
    start = cycle;
    while (!(probe < tb_phase_pkg::probes && tb_phase_pkg::current_phase[probe] == phase
             && tb_phase_pkg::current_since[probe] >= since)) begin
      if (cycle - start > limit) begin
        error(name, $sformatf(
              "decoder probe %0d never spent %0d cycles in phase %0d", probe, since, phase));
        return;
      end
      @(posedge clk);
    end
    $display("[%s] cycle %0d: %s in phase %0d for %0d cycles", name, cycle,
             tb_phase_pkg::probe_name[probe], phase, tb_phase_pkg::current_since[probe]);
  endtask

  // Resets in mid-traffic

  task automatic core_reset_action(int experiment);
    logic  [31:0] data;
    logic         slverr;
    logic         aborted;
    logic         in_flight_done;
    int           low_cycles;
    int           access;
    int           delay;
    string        access_name;
    low_cycles = int'(setting("reset_cycles", 13));
    delay = int'(setting("reset_delay", 1));
    access = int'(setting("reset_access", 1));
    access_name = (access == 1) ? string'("THROTTLE_4 write")
        : (access == 2) ? string'("ID read") : string'("no access");
    in_flight_done = 1'b0;

    // Start an access and reset the core while it waits for the core
    if (access != 0) begin
      fork
        begin
          if (access == 1) begin
            apb_access(1'b1, REG_THROTTLE_4, 32'h00AA_00BB, 4'hF, START_NOW, data, slverr, aborted);
          end else begin
            apb_access(1'b0, REG_ID, 32'd0, 4'h0, START_NOW, data, slverr, aborted);
          end
          in_flight_done = 1'b1;
          $display(
              "[%s] cycle %0d: access in flight ended with PSLVERR %0b data 0x%08h, %0d cycles after the reset started",
              name, cycle, slverr, data, cycle - reset_start);
        end
      join_none
      wait (apb_in_access === 1'b1);
      repeat (delay) @(posedge clk);
      if (in_flight_done) begin
        error(name, "the access finished before the core reset could start");
      end
    end
    @(posedge clk);
    rst_n <= 1'b0;
    reset_start = cycle;
    table_reset();
    ctrl_enable = 1'b0;
    $display("[%s] cycle %0d: core reset for %0d cycles, %s in flight", name, cycle, low_cycles,
             access_name);
    readout.abort();
    sequencer.abort();
    scoreboard.abort();

    // Release the reset in its own time
    fork
      begin
        repeat (low_cycles) @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none

    // End the access in flight within five pclk cycles, either refused or performed
    if (access != 0) begin
      realtime reset_time;
      reset_time = $realtime;
      wait (in_flight_done);
      if ($realtime - reset_time > 5 * PCLK_PERIOD_NS + CLK_PERIOD_NS) begin
        error(name, $sformatf(
              "%s in flight at the core reset ended %0t after the reset started, expected within five pclk cycles",
              access_name,
              $realtime - reset_time
              ));
      end
      if (aborted || !((slverr === 1'b1 && data === 32'd0)
          || (slverr === 1'b0 && (access == 1 || data === ID_VALUE)))) begin
        error(name, $sformatf(
              "%s in flight at the core reset: PSLVERR %0b data 0x%08h, expected PSLVERR 1 data 0, or OKAY with the register value",
              access_name,
              slverr,
              data
              ));
      end
    end

    // Access in the first pclk cycle after the reset ends
    @(posedge clk);
    if (rst_n === 1'b1) begin
      $display(
          "[%s] cycle %0d: the %s in flight outlasted the %0d-cycle core reset, so this reset has no first-cycle access",
          name, cycle, access_name, low_cycles);
    end else begin
      apb_access(1'b0, REG_ID, 32'd0, 4'h0, START_AFTER_CORE_RESET, data, slverr, aborted);
      if (aborted || !((slverr === 1'b1 && data === 32'd0)
          || (slverr === 1'b0 && data === ID_VALUE))) begin
        error(name, $sformatf(
              "read in the first pclk cycle after the core reset: PSLVERR %0b data 0x%08h, expected PSLVERR 1 data 0, or OKAY with the ID",
              slverr,
              data
              ));
      end else begin
        $display(
            "[%s] cycle %0d: read in the first pclk cycle after the reset ended with PSLVERR %0b",
            name, cycle, slverr);
      end
    end

    wait_ready();
    check_reset_registers();
    disabled_phase = 1'b1;
  endtask

  task automatic apb_reset_action();
    logic [31:0] data;
    logic        slverr;
    logic        aborted;
    logic        in_flight_done;
    logic        irq_before;
    int          low_cycles;
    low_cycles     = int'(setting("reset_cycles", 5));
    in_flight_done = 1'b0;
    irq_before     = irq;

    // Start a write and reset the APB side while it waits for the core
    fork
      begin
        apb_access(1'b1, REG_THROTTLE_4, 32'h0088_0099, 4'hF, START_NOW, data, slverr, aborted);
        in_flight_done = 1'b1;
      end
    join_none
    wait (apb_in_access === 1'b1);
    @(posedge pclk);
    if (in_flight_done) begin
      error(name, "the access finished before the APB reset could start");
    end
    apb_reset_req <= 1'b1;
    $display("[%s] cycle %0d: APB reset for %0d pclk cycles, THROTTLE_4 write in flight", name,
             cycle, low_cycles);
    @(posedge pclk);
    for (int k = 0; k < low_cycles; k++) begin
      @(posedge pclk);
      if (k > 0 && (bus_pready !== 1'b1 || bus_pslverr !== 1'b0 || irq !== 1'b0)) begin
        error(name, $sformatf(
              "in APB reset: PREADY %0b PSLVERR %0b irq %0b, expected 1 0 0",
              bus_pready,
              bus_pslverr,
              irq
              ));
      end
    end
    wait (in_flight_done);
    if (!aborted) begin
      error(name, "the write in flight was not cut by the APB reset");
    end

    // The first access after the reset waits for the core side, then completes
    fork
      begin
        @(posedge pclk);
        apb_reset_req <= 1'b0;
      end
    join_none
    apb_access(1'b0, REG_THROTTLE_4, 32'd0, 4'h0, START_AFTER_APB_RESET, data, slverr, aborted);
    if (aborted || slverr !== 1'b0 || data !== 32'h0088_0099) begin
      error(name, $sformatf(
            "read in the first pclk cycle after the APB reset: PSLVERR %0b data 0x%08h, expected PSLVERR 0 data 0x00880099",
            slverr,
            data
            ));
    end

    // The interrupt comes back once both sides are out of reset
    if (irq_before) begin
      repeat (20) @(posedge pclk);
      if (irq !== 1'b1) error(name, "interrupt did not return after the APB reset");
      else $display("[%s] interrupt low in the APB reset and back after it", name);
    end
    $display("[%s] cycle %0d: APB reset done, the in-flight write took effect", name, cycle);
  endtask

  // Error responses and byte strobes
  task automatic check_register_access();
    logic [31:0] data;
    logic        slverr;
    logic        aborted;
    $display("[%s] cycle %0d: register access checks", name, cycle);
    write_reg(REG_ID, 32'h1234_5678, 4'hF, 1'b1);
    check_reg(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID after a write");
    write_reg(REG_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_reg(REG_FRAMES_OK, 32'h5, 4'hF, 1'b1);
    check_reg(REG_FRAMES_OK, 32'd0, 32'hFFFF_FFFF, "FRAMES_OK after a write");
    write_reg(12'h070, 32'h1, 4'hF, 1'b1);
    write_reg(12'hFFC, 32'h1, 4'hF, 1'b1);
    apb_access(1'b0, 12'h070, 32'd0, 4'h0, START_NOW, data, slverr, aborted);
    if (slverr !== 1'b1) error(name, "read of unmapped 0x070 completed without PSLVERR");
    for (int d = 0; d < 16; d++) begin
      logic legal;
      legal = d == 3 || d == 5 || d == 7 || d == 9 || d == 11;
      if (!legal) write_reg(REG_CONFIG, 32'(d), 4'hF, 1'b1);
    end
    check_reg(REG_CONFIG, 32'h0000_000B, 32'hFFFF_FFFF, "CONFIG after refused writes");

    // A feed-forward request while disabled is answered LOST
    begin
      logic [7:0] tag;
      logic       outcome;
      logic [1:0] status;
      logic       answered;
      disabled_phase = 1'b0;
      sequencer.lone_request(32'd5, 8'hA5, tag, outcome, status, answered);
      repeat (4) @(posedge clk);
      disabled_phase = 1'b1;
      if (!answered || tag !== 8'hA5 || outcome !== 1'b0 || status !== 2'd1) begin
        error(name, $sformatf(
              "request while disabled: answered %0b tag 0x%02h outcome %0b status %0d, expected tag 0xa5 outcome 0 status 1 (LOST)",
              answered,
              tag,
              outcome,
              status
              ));
      end
    end

    // Write single bytes of THROTTLE_2, whose reserved bits read zero
    write_reg(12'h048, 32'hAABB_CCDD, 4'b0101);
    check_reg(12'h048, 32'h00BB_00DD, 32'hFFFF_FFFF, "THROTTLE_2 after bytes 0 and 2");
    write_reg(12'h048, 32'hFFFF_FFFF, 4'b1010);
    check_reg(12'h048, 32'h01BB_01DD, 32'hFFFF_FFFF, "THROTTLE_2 after bytes 1 and 3");
    write_reg(12'h048, 32'h1234_5678, 4'b0000);
    check_reg(12'h048, 32'h01BB_01DD, 32'hFFFF_FFFF, "THROTTLE_2 after a write without strobes");
    write_reg(12'h048, 32'h0050_0060);

    // CONFIG is refused while enabled
    disabled_phase = 1'b0;
    write_reg(REG_CTRL, 32'h1);
    write_reg(REG_CONFIG, 32'h0000_0015, 4'hF, 1'b1);
    check_reg(REG_CONFIG, 32'h0000_000B, 32'hFFFF_FFFF, "CONFIG after a write while enabled");
    check_reg(REG_STATUS, 32'h0000_0125, 32'h0000_01FD, "STATUS while enabled without frames");
    write_reg(REG_CTRL, 32'h0);
    check_reg(REG_STATUS, 32'h0000_00A0, 32'h0000_01FD, "STATUS after disable");
    repeat (8) @(posedge clk);
    disabled_phase = 1'b1;
  endtask

  // Interrupt level follows IRQ_STATUS and IRQ_ENABLE
  task automatic check_interrupt();
    logic [31:0] data;
    read_reg(REG_IRQ_STATUS, data);
    if (!data[1]) error(name, "IRQ_STATUS.DONE not set after the final commit");
    write_reg(REG_IRQ_ENABLE, 32'h2);
    repeat (6) @(posedge pclk);
    if (irq !== 1'b1) error(name, "o_irq low with IRQ_STATUS.DONE and IRQ_ENABLE.DONE set");
    write_reg(REG_IRQ_STATUS, 32'h2);
    check_reg(REG_IRQ_STATUS, 32'd0, 32'h2, "IRQ_STATUS.DONE after W1C");
    repeat (6) @(posedge pclk);
    if (irq !== 1'b0) error(name, "o_irq high after IRQ_STATUS.DONE was cleared");
    write_reg(REG_IRQ_ENABLE, 32'h0);
    $display("[%s] cycle %0d: interrupt set and cleared", name, cycle);
  endtask

  // Backlog measurements

  always @(posedge clk) begin
    if (measuring) begin
      if (s_tvalid && s_tready && s_tlast) begin
        depth_estimate++;
        if (cross_cycle < 0 && depth_estimate >= throttle_rise) begin
          cross_cycle = cycle;
          if (throttle_level != 0) early_level_cycle = cycle;
        end
      end
      if (trace_x_valid === 1'b1 && trace_x_kind == KIND_MARKER) begin
        depth_estimate -= trace_x_index;
      end
      if (cross_cycle >= 0 && level_cycle < 0 && throttle_level >= 1) level_cycle = cycle;
      if (burst_end_cycle < 0 && burst_end_round >= 0 && readout.round_accept.exists(
              burst_end_round
          )) begin
        burst_end_cycle = readout.round_accept[burst_end_round];
      end
      if (burst_end_cycle >= 0 && level_up && throttle_level === 3'd0) level_falls.push_back(cycle);
      level_up = throttle_level !== 3'd0;
      if (stall === 1'b1) stall_reasons[stall_reason]++;
    end
  end

  // Outputs while the patch is lost and before the link starts
  always @(posedge clk) begin
    string text;

    // The stall reason leaves DISABLED once the core has taken the enable
    if (enable_watch && enable_cycle < 0 && stall_reason !== REASON_DISABLED) enable_cycle = cycle;
    if (measuring) begin
      if (patch_lost === 1'b1 && lost_cycle < 0) begin
        lost_cycle = cycle;
        $display("[%s] cycle %0d: patch lost, %0d cycles after enable, %0d frames sent", name,
                 cycle, cycle - origin, readout.frames_sent);
      end

      // Allow the registered outputs two cycles, and tready a few more
      if (lost_watch && lost_cycle >= 0 && cycle > lost_cycle + 2) begin
        text = "";
        if (patch_lost !== 1'b1) text = {text, " patch_lost fell"};
        if (stall !== 1'b1 || stall_reason !== REASON_LOST) begin
          text = {text, $sformatf(" stall %0b reason %0d", stall, stall_reason)};
        end
        if (cycle > lost_cycle + 8 && s_tready !== 1'b1) text = {text, " tready low"};
        if (text != "" && text != lost_failure) begin
          error(name, $sformatf(
                "cycle %0d, patch lost since %0d:%s, expected stall reason LOST and tready high",
                cycle,
                lost_cycle,
                text
                ));
        end
        lost_failure = text;
      end

      if (link_watch && first_frame_cycle < 0 && readout.frames_sent > 0) first_frame_cycle = cycle;
      if (link_watch && cycle >= origin + 4 && lost_cycle < 0 && first_frame_cycle < 0) begin
        no_link_cycles++;
        if (tinj_req === 1'b1) held_request_cycles++;
        text = "";
        if (stall !== 1'b1 || stall_reason !== REASON_NO_LINK) begin
          text = $sformatf(" stall %0b reason %0d", stall, stall_reason);
        end
        if (text != "" && text != link_failure) begin
          error(name, $sformatf(
                "cycle %0d, no round yet:%s, expected stall reason NO_LINK", cycle, text));
        end
        link_failure = text;
      end
      if (link_watch && first_frame_cycle >= 0 && link_release_cycle < 0
          && stall_reason !== REASON_NO_LINK) begin
        link_release_cycle = cycle;
      end
    end
  end

  // Read FRAMES_OK once the patch is lost, to compare with its value at the end
  task automatic read_at_loss();
    while (lost_watch && lost_cycle < 0) @(posedge clk);
    if (lost_watch) begin
      repeat (4) @(posedge clk);
      frames_at_loss = readout.frames_sent;
      read_reg(REG_FRAMES_OK, frames_ok_at_loss);
      $display("[%s] cycle %0d: FRAMES_OK %0d after the loss, %0d of %0d frames sent", name, cycle,
               frames_ok_at_loss, frames_at_loss, readout.frame_count);
    end
    lost_read_done = 1'b1;
  endtask

  // Poll QUEUE_DEPTH and keep the curve in a file beside the stimulus
  task automatic poll_depth(string path);
    logic [31:0] data;
    logic        slverr;
    logic        aborted;
    int          fd;
    fd = $fopen(path, "w");
    while (polling) begin
      apb_access(1'b0, REG_QUEUE_DEPTH, 32'd0, 4'h0, START_NOW, data, slverr, aborted);
      if (!slverr && !aborted) begin
        if (fd != 0) $fdisplay(fd, "%0d %0d %0d", cycle - origin, data[8:0], throttle_level);
        if (data[8:0] > poll_peak) poll_peak = data[8:0];
        poll_cycle.push_back(cycle);
        poll_depth_value.push_back(data[8:0]);
      end
      repeat (int'(setting("poll_cycles", 40))) @(posedge clk);
    end
    if (fd != 0) $fclose(fd);
  endtask

  function automatic void metric(string what, real value, string unit, string target);
    $display("METRIC %s%s %0.1f %s%s", PREFIX, what, value, unit, target);
  endfunction

  // Print every value of one measure of a draw, for pooling draws run apart
  function automatic void samples(string what, longint values[$]);
    string text;
    text = "";
    foreach (values[k]) text = {text, $sformatf(" %0d", values[k])};
    $display("SAMPLES %s%s%s%s", PREFIX, what, draw_field(), text);
  endfunction

  // Print mean, 99th percentile (nearest rank) and worst of one measure on a FIGURE line
  function automatic void figure(string what, longint values[$], string count_name, string extra);
    longint sorted[$];
    longint sum;
    sorted = values;
    sorted.sort();
    sum = 0;
    foreach (sorted[k]) sum += sorted[k];
    $display("FIGURE %s%s mean=%0.1f p99=%0d max=%0d %s=%0d%s", PREFIX, what,
             real'(sum) / sorted.size(), sorted[(sorted.size()*99+99)/100-1], sorted[$],
             count_name, sorted.size(), extra);
  endfunction

  // Last round of a window, whose frame completes its input
  function automatic longint window_last_round(int d, longint final_round, int t, int w);
    if (scoreboard.marker_count[t][w] == d
        && longint'(scoreboard.marker_first[t][w]) + d - 1 != final_round) begin
      return longint'(scoreboard.marker_first[t][w]) + 2 * d - 1;
    end
    return final_round;
  endfunction

  task automatic report_rate(int d, longint final_round);
    longint latency     [$];
    longint final_first;
    logic   pool;
    pool = setting("pool", 0) != 0;

    // Window latency from its last frame to its marker
    for (int t = 0; t < 2; t++) begin
      latency.delete();
      for (int w = 0; w < scoreboard.marker_cycle[t].size(); w++) begin
        longint last_round;
        last_round = window_last_round(d, final_round, t, w);
        if (readout.round_accept.exists(int'(last_round))) begin
          latency.push_back(scoreboard.marker_cycle[t][w] - readout.round_accept[int'(last_round)]);
        end
      end
      if (latency.size() == 0) begin
        error(name, $sformatf("no window of type %0d could be timed", t));
        continue;
      end
      if (pool) begin
        foreach (latency[k]) pooled_decode[t].push_back(latency[k]);
        samples($sformatf("decode type=%s", t == 0 ? "x" : "z"), latency);
        figure($sformatf("decode type=%s", t == 0 ? "x" : "z"), latency, "windows", {
               " from=last_frame", draw_field()});
      end else begin
        check_decode(t, latency, "");
      end
    end

    // Feed-forward latency from the last frame of the committing window
    latency.delete();
    final_first = scoreboard.marker_first[0].size() > 0 ? scoreboard.marker_first[0][$] : 0;
    for (int j = 0; j < sequencer.responses; j++) begin
      longint round;
      longint last_round;
      longint begin_cycle;
      if (sequencer.response_status[j] != FF_OK) continue;
      round      = sequencer.request_round[j];
      last_round = (round >= final_first) ? final_round : (round / d) * d + 2 * d - 1;
      if (!readout.round_accept.exists(int'(last_round))) continue;
      begin_cycle = readout.round_accept[int'(last_round)];
      if (sequencer.request_accept[j] > begin_cycle) begin_cycle = sequencer.request_accept[j];
      latency.push_back(sequencer.response_first_valid[j] - begin_cycle);
    end
    if (pool) draws_measured++;
    if (latency.size() == 0) begin
      error(name, "no feed-forward response could be timed");
    end else if (pool) begin
      foreach (latency[k]) pooled_latency.push_back(latency[k]);
      samples("ff_latency", latency);
      figure("ff_latency", latency, "responses", draw_field());
    end else begin
      check_latency(latency, "");
    end

    // Pooled figures once the last draw has run
    if (pool && setting("draws_summary", 0) != 0) begin
      for (int t = 0; t < 2; t++) begin
        if (pooled_decode[t].size() == 0) error(name, $sformatf("no pooled window of type %0d", t));
        else check_decode(t, pooled_decode[t], " pooled");
      end
      if (pooled_latency.size() == 0) error(name, "no pooled feed-forward response");
      else check_latency(pooled_latency, " pooled");
    end
  endtask

  // Mean decode time of one type against its target
  task automatic check_decode(int t, longint latency[$], string label);
    longint sum;
    real    mean;
    longint target;
    sum = 0;
    foreach (latency[k]) sum += latency[k];
    mean   = real'(sum) / latency.size();
    target = setting("target_decode", 0);
    metric(t == 0 ? "window_cycles_x_mean" : "window_cycles_z_mean", mean, "cycles", $sformatf(
           "%s over %0d windows, last frame to marker (target %0d)", label, latency.size(), target
           ));
    figure($sformatf("decode type=%s", t == 0 ? "x" : "z"), latency, "windows", {
           " from=last_frame",
           label != "" ? $sformatf(" draws=%0d", draws_measured) : "",
           target > 0 ? $sformatf(" target_mean=%0d", target) : ""
           });
    if (target > 0 && mean > target) begin
      error(name, $sformatf(
            "mean window cycles of type %0d is %0.1f%s, target %0d", t, mean, label, target));
    end
  endtask

  // 99th-percentile feed-forward latency against its target
  task automatic check_latency(longint latency[$], string label);
    longint sorted [$];
    int     index;
    int     above;
    longint target;
    sorted = latency;
    sorted.sort();
    index  = (sorted.size() * 99 + 99) / 100 - 1;
    target = setting("target_ff_p99", 0);
    above  = 0;
    foreach (sorted[k]) if (target > 0 && sorted[k] > target) above++;
    metric("ff_latency_p99", real'(sorted[index]), "cycles", $sformatf(
           "%s over %0d responses, max %0d (target %0d)", label, sorted.size(), sorted[$], target));
    figure("ff_latency", sorted, "responses", {
           label != "" ? $sformatf(" draws=%0d above_target=%0d", draws_measured, above) : "",
           target > 0 ? $sformatf(" target_p99=%0d", target) : ""
           });
    if (target > 0 && sorted[index] > target) begin
      error(name, $sformatf(
            "99th-percentile feed-forward latency %0d%s, target %0d", sorted[index], label, target
            ));
    end
  endtask

  task automatic report_burst(int d, longint final_round, logic [31:0] depth_register);
    longint target;
    real    rounds;
    int     round_period;
    logic   draws;
    logic   lost;
    logic   missed;
    longint peak_target;
    longint release_target;
    longint release_level;
    round_period = 80;
    draws        = cfg.exists("draw");
    lost         = lost_cycle >= 0;
    rounds       = -1.0;
    metric("queue_peak", real'(depth_register[24:16]), "rounds", $sformatf(
           " from QUEUE_DEPTH, polled peak %0d (target below %0d)",
           poll_peak,
           setting(
               "target_peak", 192
           )
           ));
    $display("FIGURE %squeue_peak rounds=%0d polled=%0d target_below=%0d%s%s", PREFIX,
             depth_register[24:16], poll_peak, setting("target_peak", 192), draw_field(),
             draws ? $sformatf(" lost=%0d", lost) : "");
    if (!draws && depth_register[24:16] >= setting("target_peak", 192)) begin
      error(name, $sformatf(
            "queue peak %0d, target below %0d", depth_register[24:16], setting("target_peak", 192)
            ));
    end

    // Throttle reaction from the last word of the frame that brings depth to RISE
    if (cross_cycle < 0 || level_cycle < 0) begin
      error(name, $sformatf(
            "throttle reaction not measured: crossing at %0d, level 1 at %0d",
            cross_cycle,
            level_cycle
            ));
    end else begin
      longint reaction;
      longint allowance;
      reaction  = level_cycle - cross_cycle;
      target    = setting("target_reaction", 8);
      allowance = setting("ingest_allowance", 15);
      metric("throttle_reaction_from_frame", real'(reaction), "cycles", $sformatf(
             " (target %0d from the depth crossing, plus %0d for the frame's own ingest)",
             target,
             allowance
             ));
      $display("FIGURE %sthrottle_reaction cycles=%0d target=%0d allowance=%0d%s", PREFIX,
               reaction, target, allowance, draw_field());
      if (early_level_cycle >= 0) begin
        error(name, $sformatf(
              "throttle level was already up when depth reached RISE, cycle %0d", early_level_cycle
              ));
      end
      if (reaction > target + allowance) begin
        error(name, $sformatf(
              "level 1 rose %0d cycles after the frame that reached RISE, bound %0d",
              reaction,
              target + allowance
              ));
      end
    end

    // Find the first poll past the peak that reads depth below THROTTLE_1.RELEASE
    begin
      int peak_index;
      peak_index = 0;
      foreach (poll_depth_value[k]) begin
        if (poll_depth_value[k] > poll_depth_value[peak_index]) peak_index = k;
      end
      for (int k = peak_index; k < poll_depth_value.size(); k++) begin
        if (release_cycle < 0 && poll_depth_value[k] < setting("throttle_release", 48)) begin
          release_cycle = poll_cycle[k];
        end
      end

      // Time the return by the first fall of the throttle level to 0 past the peak.
      // A commit can take depth below RELEASE for less than a poll period before the next
      // frame lifts it again, so the polls alone can miss the return by several rounds.
      if (poll_cycle.size() != 0) begin
        foreach (level_falls[k]) begin
          if (return_cycle < 0 && level_falls[k] > poll_cycle[peak_index]) return_cycle = level_falls[k];
        end
      end
    end

    // Check the level against the polls
    if (!lost && release_cycle >= 0 && (return_cycle < 0 || return_cycle > release_cycle)) begin
      error(name, $sformatf(
            "depth read below RELEASE at cycle %0d, throttle level not 0 until cycle %0d",
            release_cycle,
            return_cycle
            ));
    end

    if (burst_end_cycle < 0 || return_cycle < 0) begin
      if (!draws || !lost) begin
        error(name, $sformatf(
              "release not measured: burst end %0d, level 0 at %0d, depth read below RELEASE at %0d",
              burst_end_cycle,
              return_cycle,
              release_cycle
              ));
      end
    end else begin
      real polled;
      polled = release_cycle < 0 ? -1.0 : real'(release_cycle - burst_end_cycle) / round_period;
      rounds = real'(return_cycle - burst_end_cycle) / round_period;
      target = setting("target_release", 400);
      metric("release_rounds", rounds, "rounds", $sformatf(
             " after the burst to throttle level 0, depth read below RELEASE after %0.1f (target %0d)",
             polled,
             target
             ));
      $display("FIGURE %srelease rounds=%0.1f polled=%0.1f target=%0d%s", PREFIX, rounds, polled,
               target, draw_field());
      if (!draws && rounds > target) begin
        error(name, $sformatf("depth released after %0.1f rounds, target %0d", rounds, target));
      end
    end
    report_burst_windows(d, final_round);
    if (!draws) return;

    // Tally the draw. A lost patch empties the queue, so its release does not count.
    missed = lost;
    draws_measured++;
    if (lost) draws_lost++;
    if (depth_register[24:16] > draws_peak_max) draws_peak_max = depth_register[24:16];
    if (depth_register[24:16] >= setting("target_peak", 192)) begin
      draws_peak_missed++;
      missed = 1'b1;
    end
    if (!lost && rounds > draws_release_max) draws_release_max = rounds;
    if (lost || rounds < 0.0 || rounds > setting("target_release", 400)) begin
      draws_release_missed++;
      missed = 1'b1;
    end
    if (!missed) draws_met++;
    $display("[%s] draw %0d: queue peak %0d, released after %0.1f rounds%s", name, setting(
             "draw", 0), depth_register[24:16], rounds, lost ? ", patch lost" : "");

    // Figures over every draw once the last has run
    if (setting("draws_summary", 0) == 0) return;
    peak_target    = setting("target_peak", 192);
    release_target = setting("target_release", 400);
    release_level  = setting("throttle_release", 48);
    $display("FIGURE burst_draws draws=%0d met=%0d lost=%0d peak_missed=%0d release_missed=%0d %s",
             draws_measured, draws_met, draws_lost, draws_peak_missed, draws_release_missed,
             $sformatf("peak_max=%0d release_max=%0.1f target_peak_below=%0d target_release=%0d",
                       draws_peak_max, draws_release_max, peak_target, release_target));
    if (draws_lost != 0) begin
      error(name, $sformatf("patch lost in %0d of %0d draws", draws_lost, draws_measured));
    end
    if (draws_peak_missed != 0) begin
      error(name, $sformatf(
            "queue peak at or above %0d in %0d of %0d draws, highest %0d",
            peak_target,
            draws_peak_missed,
            draws_measured,
            draws_peak_max
            ));
    end
    if (draws_release_missed != 0) begin
      error(name, $sformatf(
            "depth not below %0d within %0d rounds in %0d of %0d draws",
            release_level,
            release_target,
            draws_release_missed,
            draws_measured
            ));
    end
  endtask

  // Time the windows that hold burst rounds. A window's load is not visible at the ports, so it
  // is timed from the later of its last frame and its type's previous marker, which charges a
  // backlogged window its reload and makes the times add up to the commit spacing.
  task automatic report_burst_windows(int d, longint final_round);
    longint burst_first;
    longint ceiling;
    longint times       [$];
    burst_first = setting("burst_start_round", -1);
    if (!$value$plusargs("window_ceiling=%d", ceiling)) ceiling = 0;
    if (burst_first < 0 || burst_end_round < burst_first) begin
      error(name, $sformatf(
            "burst rounds unknown (%0d to %0d), windows not timed", burst_first, burst_end_round));
      return;
    end
    for (int t = 0; t < 2; t++) begin
      times.delete();
      for (int w = 0; w < scoreboard.marker_cycle[t].size(); w++) begin
        longint first_round;
        longint last_round;
        longint start_cycle;
        string  origin_name;
        first_round = scoreboard.marker_first[t][w];
        last_round  = window_last_round(d, final_round, t, w);
        if (last_round < burst_first || first_round > burst_end_round) continue;
        if (!readout.round_accept.exists(int'(last_round))) begin
          error(name, $sformatf(
                "type %0d window %0d holds burst rounds, but the frame of its round %0d was not seen",
                t,
                w,
                last_round
                ));
          continue;
        end
        start_cycle = readout.round_accept[int'(last_round)];
        origin_name = "last frame";
        if (w > 0 && scoreboard.marker_cycle[t][w-1] > start_cycle) begin
          start_cycle = scoreboard.marker_cycle[t][w-1];
          origin_name = "previous marker";
        end
        times.push_back(scoreboard.marker_cycle[t][w] - start_cycle);
        $display("[%s] type %0d window %0d, rounds %0d to %0d: %0d cycles from its %s", name, t, w,
                 first_round, last_round, times[$], origin_name);
        if (ceiling > 0 && times[$] > ceiling) begin
          error(name, $sformatf(
                "type %0d window %0d, rounds %0d to %0d, took %0d cycles, ceiling %0d",
                t,
                w,
                first_round,
                last_round,
                times[$],
                ceiling
                ));
        end
      end
      if (times.size() == 0) begin
        error(name, $sformatf("no window of type %0d holds burst rounds", t));
      end else begin
        figure($sformatf("burst_window type=%s", t == 0 ? "x" : "z"), times, "windows", {
               ceiling > 0 ? $sformatf(
                   " from=last_frame_or_marker target_max=%0d", ceiling
               ) : " from=last_frame_or_marker",
               draw_field()
               });
      end
    end
  endtask

  // Register pairs and window timing

  function automatic int windows_both();
    return scoreboard.windows_seen[0] < scoreboard.windows_seen[1] ? scoreboard.windows_seen[0]
        : scoreboard.windows_seen[1];
  endfunction

  // Read registers back to back and check the fields of each read against each other. A field
  // that follows a live value and a field registered from it must come from one cycle.
  task automatic poll_pairs(int registers);
    logic   [11:0] addresses      [$];
    logic   [11:0] address;
    logic   [31:0] data;
    logic          slverr;
    logic          aborted;
    longint        start_cycle;
    int            commits_before;
    int            peak_before;
    int            maximum_before;
    logic          done_before;
    logic          running_before;
    int            applied;
    int            copied_before;
    logic          valid_before;
    logic   [ 3:0] final_value;
    int            index;
    string         text;
    pair_busy = 1'b1;
    if (registers[0]) addresses.push_back(REG_QUEUE_DEPTH);
    if (registers[1]) addresses.push_back(REG_DECODE_TIME);
    if (registers[2]) addresses.push_back(REG_STATUS);
    if (registers[3]) addresses.push_back(REG_TABLE_STATUS);
    if (registers[4]) addresses.push_back(REG_FINAL_OUTCOME);
    pair_reads.delete();
    pair_depth_max = 0;
    pair_peak_last = 0;
    peak_before    = 0;
    maximum_before = 0;
    done_before    = 1'b0;
    running_before = 1'b1;
    copied_before  = -1;
    valid_before   = 1'b0;
    index          = 0;
    while (polling && addresses.size() > 0) begin
      address = addresses[index%addresses.size()];
      index++;
      start_cycle    = cycle;
      commits_before = windows_both();
      apb_access(1'b0, address, 32'd0, 4'h0, START_NOW, data, slverr, aborted);

      // No APPLY write can complete while the poll has the port, so the count taken here
      // is the one the read saw
      applied = generation;
      if (aborted || slverr) begin
        error(name, $sformatf(
              "poll of 0x%03h at cycle %0d: PSLVERR %0b aborted %0b",
              address,
              start_cycle,
              slverr,
              aborted
              ));
        continue;
      end
      text = "";
      case (address)
        REG_QUEUE_DEPTH: begin
          pair_reads["QUEUE_DEPTH"]++;
          if (data[24:16] < data[8:0]) text = {text, " peak below depth"};
          if (data[24:16] < peak_before)
            text = {text, $sformatf(" peak fell from %0d since the enable", peak_before)};
          if (data[8:0] > 9'd256) text = {text, " depth above 256"};
          if ((data & ~32'h01FF_01FF) != 0) text = {text, " reserved bits set"};
          if (data[24:16] > peak_before) peak_before = data[24:16];
          if (data[8:0] > pair_depth_max) pair_depth_max = data[8:0];
          pair_peak_last = data[24:16];
        end
        REG_DECODE_TIME: begin
          pair_reads["DECODE_TIME"]++;

          // The average holds the last window's time only once this experiment has committed
          if (commits_before > 0 && data[31:16] < data[15:0]) begin
            text = {text, " maximum below the last decode time"};
          end
          if (data[31:16] < maximum_before)
            text = {text, $sformatf(" maximum fell from %0d since the enable", maximum_before)};
          if (data[31:16] > maximum_before) maximum_before = data[31:16];
        end
        REG_STATUS: begin
          pair_reads["STATUS"]++;
          if (data[5] !== (data[8:6] != REASON_NONE))
            text = {text, " STALL disagrees with the reason"};
          if (data[4] !== (data[8:6] == REASON_LOST)) begin
            text = {text, " PATCH_LOST disagrees with the reason"};
          end
          if (data[2] && data[3]) text = {text, " RUNNING and DONE both set"};
          if (!data[4] && !data[2] && !data[3]) text = {text, " neither RUNNING nor DONE"};
          if (!data[0] || data[1]) text = {text, " not ENABLED or INITIALIZING"};
          if (data[8:6] == REASON_DISABLED || data[8:6] == 3'd3 || data[8:6] == 3'd7) begin
            text = {text, " reason impossible while enabled"};
          end
          if (data[11:9] > 3'd4) text = {text, " throttle level above 4"};
          if (data[31:12] != 0) text = {text, " reserved bits set"};
          if (done_before && !data[3]) text = {text, " DONE fell"};
          if (!running_before && data[2]) text = {text, " RUNNING rose again"};
          done_before    = done_before || data[3];
          running_before = data[2];
        end
        REG_TABLE_STATUS: begin
          pair_reads["TABLE_STATUS"]++;

          // After the APPLY writes so far, the last copy is pending with the old generation or
          // taken with the new one
          if (data[TABLE_PENDING] ? data[3:0] != 4'(applied - 1) : data[3:0] != 4'(applied)) begin
            text = {text, $sformatf(" PENDING and GENERATION disagree after %0d copies", applied)};
          end
          if (data[TABLE_PENDING] && copied_before == applied) text = {text, " PENDING rose again"};
          if ((data & ~32'h0000_010F) != 0) text = {text, " reserved bits set"};
          if (!data[TABLE_PENDING]) copied_before = applied;
        end
        REG_FINAL_OUTCOME: begin
          pair_reads["FINAL_OUTCOME"]++;
          final_value = {
            1'(setting("final_raw", 0)),
            1'(setting("final_outcome", 0)),
            1'(setting("final_basis_out", 0)),
            1'b1
          };
          if (data[0] && data[3:0] !== final_value) begin
            text = {text, $sformatf(" VALID with fields other than 0x%0h", final_value)};
          end
          if (valid_before && !data[0]) text = {text, " VALID fell"};
          if ((data & ~32'h0000_000F) != 0) text = {text, " reserved bits set"};
          valid_before = valid_before || data[0];
        end
        default: ;
      endcase
      if (text != "") begin
        error(name, $sformatf(
              "read of 0x%03h from cycle %0d returned 0x%08h:%s", address, start_cycle, data, text
              ));
      end
    end
    pair_busy = 1'b0;
  endtask

  // Every register polled must have been read often enough to test its pairs
  task automatic report_pairs(int registers);
    logic  [31:0] data;
    string        names[$];
    if (registers[0]) names.push_back("QUEUE_DEPTH");
    if (registers[1]) names.push_back("DECODE_TIME");
    if (registers[2]) names.push_back("STATUS");
    if (registers[3]) names.push_back("TABLE_STATUS");
    if (registers[4]) names.push_back("FINAL_OUTCOME");
    foreach (names[k]) begin
      int reads;
      reads = pair_reads.exists(names[k]) ? pair_reads[names[k]] : 0;
      $display("[%s] %0d reads of %s back to back", name, reads, names[k]);
      if (reads < setting("min_pair_reads", 1)) begin
        error(name, $sformatf(
              "only %0d reads of %s, at least %0d needed",
              reads,
              names[k],
              setting(
                  "min_pair_reads", 1
              )
              ));
      end
    end

    // The final commit releases every round, and the peak holds the deepest read
    if (registers[0]) begin
      read_reg(REG_QUEUE_DEPTH, data);
      $display("[%s] QUEUE_DEPTH 0x%08h at the end, deepest read %0d", name, data, pair_depth_max);
      if (data[8:0] != 0) error(name, $sformatf("depth %0d after the final commit", data[8:0]));
      if (data[24:16] < pair_depth_max || data[24:16] < pair_peak_last) begin
        error(name, $sformatf(
              "peak %0d at the end, below a depth of %0d or a peak of %0d read before",
              data[24:16],
              pair_depth_max,
              pair_peak_last
              ));
      end
    end
  endtask

  // Read DECODE_TIME as soon as both markers of a window have left
  task automatic watch_commits();
    logic   [31:0] data;
    logic          slverr;
    logic          aborted;
    longint        start_cycle;
    int            window;
    int            last_read;
    commit_busy = 1'b1;
    commit_read_window.delete();
    commit_read_start.delete();
    commit_read_end.delete();
    commit_read_value.delete();
    last_read = -1;
    forever begin
      while (polling && windows_both() - 1 <= last_read) @(posedge clk);
      if (!polling) break;
      window      = windows_both() - 1;
      start_cycle = cycle;
      apb_access(1'b0, REG_DECODE_TIME, 32'd0, 4'h0, START_NOW, data, slverr, aborted);
      if (aborted || slverr) begin
        error(name, $sformatf(
              "DECODE_TIME read at cycle %0d: PSLVERR %0b aborted %0b", start_cycle, slverr, aborted
              ));
        continue;
      end
      commit_read_window.push_back(window);
      commit_read_start.push_back(start_cycle);
      commit_read_end.push_back(cycle);
      commit_read_value.push_back(data);
      last_read = window;
    end
    commit_busy = 1'b0;
  endtask

  // First trace entry of a window on either port, which leaves a fixed time after its commit
  // when both ports are idle
  function automatic longint window_entry(int w);
    longint x;
    longint z;
    x = scoreboard.window_start[0][w];
    z = scoreboard.window_start[1][w];
    return x < z ? x : z;
  endfunction

  function automatic longint window_markers(int w);
    longint x;
    longint z;
    x = scoreboard.marker_cycle[0][w];
    z = scoreboard.marker_cycle[1][w];
    return x > z ? x : z;
  endfunction

  // A window whose records are all queued before the previous window commits launches at that
  // commit, so the two commits are its decode time t apart, give or take the cycle in which the
  // commit is seen, a registered launch and the count of t. The first entry, which marks the
  // commit, may move by one cycle more, so the spacing of first entries must lie in t - 2 to
  // t + launch_slack.
  task automatic check_launch_spacing(int d, longint final_round);
    longint slack;
    longint allowance;
    longint excess     [$];
    longint maximum;
    int     windows;
    int     checked;
    int     no_backlog;
    int     no_read;
    int     busy_port;
    slack      = setting("launch_slack", 4);
    allowance  = setting("ingest_allowance", 32);
    windows    = windows_both();
    checked    = 0;
    no_backlog = 0;
    no_read    = 0;
    busy_port  = 0;
    maximum    = 0;
    for (int k = 0; k < commit_read_window.size(); k++) begin
      int     w;
      longint t;
      longint spacing;
      longint marker_spacing;
      longint last_round;
      longint queued;
      longint ahead;
      logic   attributed;
      w          = commit_read_window[k];
      t          = longint'(commit_read_value[k][15:0]);

      // The read must fall between this window's markers and the next window's first entry
      attributed = w + 1 >= windows || commit_read_end[k] < window_entry(w + 1);
      if (attributed && t > maximum) maximum = t;
      if (commit_read_value[k][31:16] < commit_read_value[k][15:0]) begin
        error(name, $sformatf(
              "window %0d: DECODE_TIME 0x%08h, maximum below the last decode time",
              w,
              commit_read_value[k]
              ));
      end
      if (attributed && longint'(commit_read_value[k][31:16]) < maximum) begin
        error(name, $sformatf(
              "window %0d: DECODE_TIME maximum %0d below a decode time of %0d read since the enable",
              w,
              commit_read_value[k][31:16],
              maximum
              ));
      end
      if (w == 0) continue;
      if (!attributed) begin
        no_read++;
        continue;
      end

      // Backlog: the window's last record was queued before the previous window committed
      last_round = window_last_round(d, final_round, 0, w);
      queued = readout.round_accept.exists(int'(last_round)) ?
          readout.round_accept[int'(last_round)] + allowance : window_entry(w - 1) + 1;
      if (queued > window_entry(w - 1)) begin
        no_backlog++;
        continue;
      end

      // The previous window's trace must have left before this one's first entry
      if (window_markers(w - 1) >= window_entry(w)) begin
        busy_port++;
        continue;
      end
      spacing        = window_entry(w) - window_entry(w - 1);
      marker_spacing = window_markers(w) - window_markers(w - 1);
      ahead          = window_entry(w - 1) - queued + allowance;
      excess.push_back(spacing - t);
      checked++;
      $display(
          "[%s] window %0d: first entry at cycle %0d, decode time %0d, commits %0d apart (t + %0d), markers %0d apart, round %0d queued %0d cycles ahead",
          name, w, window_entry(w), t, spacing, spacing - t, marker_spacing, last_round, ahead);
      if (spacing - t > slack || spacing - t < -2) begin
        error(name, $sformatf(
              "window %0d in a backlog: commits %0d cycles apart with a decode time of %0d, expected %0d to %0d",
              w,
              spacing,
              t,
              t - 2,
              t + slack
              ));
      end
    end
    $display(
        "[%s] %0d windows checked, %0d without a backlog, %0d without a read, %0d behind a trace",
        name, checked, no_backlog, no_read, busy_port);
    if (checked < setting("min_checked", 1)) begin
      error(name, $sformatf(
            "only %0d backlogged windows could be checked, at least %0d needed",
            checked,
            setting(
                "min_checked", 1
            )
            ));
    end else begin
      figure("commit_spacing_excess", excess, "windows", $sformatf(" target_max=%0d", slack));
    end
  endtask

  // WINDOW_BUDGET = 1 written in a backlog blows the window in progress, which launched at the
  // previous commit, as soon as the monitor sees the new value
  task automatic check_budget(int d, longint final_round);
    longint slack;
    longint allowance;
    longint last_round;
    longint queued;
    slack     = setting("budget_slack", 4);
    allowance = setting("ingest_allowance", 32);
    if (budget_write_end < 0 || budget_window < 1) begin
      error(name, "the budget was never written after a commit");
      return;
    end
    last_round = longint'(budget_window) * d + 2 * d - 1;
    queued     = -1;
    if (readout.round_accept.exists(int'(last_round))) begin
      queued = readout.round_accept[int'(last_round)] + allowance;
    end
    if (queued < 0 || queued > window_entry(budget_window - 1)) begin
      error(name, $sformatf(
            "window %0d was not backlogged: its round %0d was not queued by the previous commit",
            budget_window,
            last_round
            ));
    end
    if (lost_cycle < 0) begin
      error(name, "patch lost never rose after the budget was written");
      return;
    end
    $display(
        "[%s] patch lost at cycle %0d, %0d cycles after the previous commit's first entry and %0d after the budget write ended",
        name, lost_cycle, lost_cycle - window_entry(budget_window - 1),
        lost_cycle - budget_write_end);
    $display("FIGURE %sbudget_loss cycles_after_write=%0d target_max=%0d", PREFIX,
             lost_cycle - budget_write_end, slack);
    if (lost_cycle < budget_write_start) begin
      error(name, $sformatf("patch lost at cycle %0d, before the budget write", lost_cycle));
    end
    if (lost_cycle > budget_write_end + slack) begin
      error(name, $sformatf(
            "patch lost %0d cycles after the write of WINDOW_BUDGET = 1 ended, expected at most %0d",
            lost_cycle - budget_write_end,
            slack
            ));
    end
    if (windows_both() != budget_window) begin
      error(name, $sformatf(
            "%0d windows committed, the window in progress at the budget write was %0d",
            windows_both(),
            budget_window
            ));
    end
  endtask

  // Window and loss checks

  // Every expected window, or with windows_prefix the windows committed before a loss
  task automatic check_windows();
    logic prefix;
    prefix = setting("windows_prefix", 0) != 0;
    for (int t = 0; t < 2; t++) begin
      int target;
      target = prefix ? scoreboard.windows_seen[t] : scoreboard.expected_windows(t);
      if (scoreboard.windows_seen[t] < target || scoreboard.windows_matched[t] < target
          || scoreboard.windows_syndrome_ok[t] < target) begin
        error(name, $sformatf(
              "type %0d: %0d windows seen, %0d matched, %0d syndrome-checked, %0d expected",
              t,
              scoreboard.windows_seen[t],
              scoreboard.windows_matched[t],
              scoreboard.windows_syndrome_ok[t],
              target
              ));
      end
      if (prefix && scoreboard.windows_seen[t] < setting("min_windows", 0)) begin
        error(name, $sformatf(
              "type %0d: %0d windows committed before the loss, at least %0d needed for the check",
              t,
              scoreboard.windows_seen[t],
              setting(
                  "min_windows", 0
              )
              ));
      end
    end
    if (prefix) begin
      logic [31:0] last_round;
      $display("[%s] %0d of the model's %0d windows committed before the loss", name,
               scoreboard.windows_seen[0], scoreboard.expected_windows(0));
      if (scoreboard.windows_seen[0] != scoreboard.windows_seen[1]) begin
        error(name, $sformatf(
              "%0d X windows and %0d Z windows committed",
              scoreboard.windows_seen[0],
              scoreboard.windows_seen[1]
              ));
      end
      last_round = 32'hFFFF_FFFF;
      if (scoreboard.windows_seen[0] > 0) begin
        last_round = scoreboard.marker_first[0][$] + scoreboard.marker_count[0][$] - 1;
      end
      check_reg(REG_COMMIT_ROUND, last_round, 32'hFFFF_FFFF, "COMMIT_ROUND after the loss");
    end
  endtask

  // Frames after the loss are taken and discarded, and the queue is empty
  task automatic check_after_loss(int d);
    logic [31:0] frames_ok;
    logic [31:0] windows;
    logic [31:0] depth;
    read_reg(REG_FRAMES_OK, frames_ok);
    read_reg(REG_WINDOWS, windows);
    read_reg(REG_QUEUE_DEPTH, depth);
    $display(
        "[%s] after the loss: FRAMES_OK %0d, WINDOWS %0d, depth %0d, peak %0d, %0d frames sent after it",
        name, frames_ok, windows, depth[8:0], depth[24:16], readout.frame_count - frames_at_loss);
    if (readout.frame_count > 0 && frames_at_loss >= readout.frame_count) begin
      error(name, "no frame was sent after the loss, so discarding was not exercised");
    end
    if (frames_ok !== frames_ok_at_loss) begin
      error(name, $sformatf(
            "FRAMES_OK went from %0d after the loss to %0d, frames discarded while lost must not count",
            frames_ok_at_loss,
            frames_ok
            ));
    end
    if (frames_ok < setting("min_frames_ok", 0)) begin
      error(name, $sformatf(
            "FRAMES_OK %0d, the first window needs at least %0d",
            frames_ok,
            setting(
                "min_frames_ok", 0
            )
            ));
    end
    if (depth[8:0] !== 9'd0)
      error(name, $sformatf("QUEUE_DEPTH %0d after the loss, expected 0", depth[8:0]));
    if (windows !== 32'(scoreboard.windows_seen[0])) begin
      error(name, $sformatf(
            "WINDOWS %0d, but %0d markers were seen", windows, scoreboard.windows_seen[0]));
    end

    // The overflowing frame is counted: 256 held, d released per window, and one more
    if (setting("overflow_checks", 0) != 0) begin
      if (depth[24:16] !== 9'd256)
        error(name, $sformatf("peak depth %0d, expected 256", depth[24:16]));
      if (frames_ok !== 32'd257 + 32'(d) * windows) begin
        error(name, $sformatf(
              "FRAMES_OK %0d, expected 256 held + %0d released + 1 = %0d",
              frames_ok,
              32'(d) * windows,
              32'd257 + 32'(d) * windows
              ));
      end
    end
  endtask

  // Stall reason NO_LINK from enable until round 0, or until START_TIMEOUT
  task automatic check_link_start();
    longint start_timeout;
    start_timeout = setting("start_timeout", 80000);
    enable_watch  = 1'b0;
    $display(
        "[%s] NO_LINK checked in %0d cycles, T request held in %0d; from the enable: first frame %0d, release %0d, patch lost %0d",
        name, no_link_cycles, held_request_cycles, first_frame_cycle - enable_cycle,
        link_release_cycle - enable_cycle, lost_cycle - enable_cycle);
    if (held_request_cycles == 0)
      error(name, "no T-injection request was held while the link was down");
    if (setting("expect_lost", 0) != 0) begin
      if (enable_cycle < 0 || lost_cycle < enable_cycle + start_timeout - 4
          || lost_cycle > enable_cycle + start_timeout + 8) begin
        error(name, $sformatf(
              "patch lost %0d cycles after the stall reason left DISABLED, expected START_TIMEOUT %0d",
              lost_cycle - enable_cycle,
              start_timeout
              ));
      end
    end else if (first_frame_cycle < 0 || link_release_cycle < 0
                 || link_release_cycle - first_frame_cycle > 40) begin
      error(name, $sformatf(
            "stall reason NO_LINK ended %0d cycles after the first frame, bound 40",
            link_release_cycle - first_frame_cycle
            ));
    end
  endtask

  // Disable with requests pending; each must be answered LOST before the next enable
  task automatic disable_action(int experiment, longint watchdog);
    forever begin
      @(posedge clk);
      if (readout.all_sent() && sequencer.issued >= sequencer.request_count
          && scoreboard.windows_seen[0] >= scoreboard.expected_windows(
              0
          ) && scoreboard.windows_seen[1] >= scoreboard.expected_windows(
              1
          )) begin
        break;
      end
      if (cycle - origin > watchdog) begin
        error(name, $sformatf(
              "watchdog after %0d cycles before the disable: %s", watchdog, end_state()));
        break;
      end
    end
    repeat (int'(setting("disable_wait", 400))) @(posedge clk);
    sequencer.stop_injection();
    for (int k = 0; k < 4000 && tinj_req; k++) @(posedge clk);
    if (tinj_req) sequencer.withdraw_injection();

    // State before the disable
    check_reg(REG_COMMIT_ROUND, 32'(setting("commit_round", -1)), 32'hFFFF_FFFF,
              "COMMIT_ROUND before the disable");
    foreach (check_addr[k]) check_reg(check_addr[k], check_value[k], check_mask[k], check_name[k]);
    check_reg(REG_GRANTS, 32'(sequencer.grants), 32'hFFFF_FFFF, "GRANTS");
    check_reg(REG_FF_REQUESTS, 32'(sequencer.request_accept.size()), 32'hFFFF_FFFF, "FF_REQUESTS");
    $display("[%s] cycle %0d: disabling with %0d feed-forward requests pending", name, cycle,
             sequencer.outstanding());
    if (sequencer.outstanding() == 0)
      error(name, "no feed-forward request was pending at the disable");

    // Pending requests are answered at the disable
    write_ctrl(32'h0);
    for (int k = 0; k < 2000 && !sequencer.all_answered(); k++) @(posedge clk);
    if (!sequencer.all_answered()) begin
      error(name, $sformatf(
            "%0d of %0d responses 2000 cycles after the disable",
            sequencer.responses,
            sequencer.expect_tag.size()
            ));
    end
    check_reg(REG_STATUS, 32'h0000_00A0, 32'h0000_01FD, "STATUS after the disable");
    repeat (100) @(posedge clk);
    measuring = 1'b0;
    check_windows();
    if (sequencer.responses != sequencer.expect_tag.size()) begin
      error(name, $sformatf(
            "%0d feed-forward responses, %0d expected",
            sequencer.responses,
            sequencer.expect_tag.size()
            ));
    end
    disabled_phase = 1'b1;
    $display("[%s] experiment %0d: disabled mid-run, %0d windows per type checked, %0d responses",
             name, experiment, scoreboard.windows_seen[0], sequencer.responses);
  endtask

  // The disable reaches the ports as stall reason DISABLED
  always @(posedge clk) begin
    if (disable_watch && disable_effect < 0 && stall_reason === REASON_DISABLED) begin
      disable_effect = cycle;
    end
  end

  // Disable at a chosen cycle around one window's trace. A committed window must finish it.
  task automatic trace_disable_action(int experiment, longint watchdog);
    int     w;
    int     request;
    longint issue;
    longint first;
    longint last;
    longint offset;
    logic   completed [2];
    string  placement;
    w       = int'(setting("disable_window", 1));
    request = int'(setting("commit_request", 0));

    // Wait for the window's markers when calibrating, else for the chosen cycle
    if (sweep_calibrate) begin
      while (!(scoreboard.windows_seen[0] > w && scoreboard.windows_seen[1] > w)
             && cycle - origin <= watchdog) begin
        @(posedge clk);
      end
      repeat (50) @(posedge clk);
    end else begin
      while (cycle < origin + sweep_shift + sweep_first + sweep_target - sweep_latency + sweep_nudge
             && cycle - origin <= watchdog) begin
        @(posedge clk);
      end
    end
    if (cycle - origin > watchdog) begin
      error(name, $sformatf(
            "watchdog after %0d cycles before the disable: %s", watchdog, end_state()));
    end

    // Clear CTRL.ENABLE and see it at the stall reason
    disable_effect = -1;
    disable_watch  = 1'b1;
    issue          = cycle;
    write_ctrl(32'h0);
    for (int k = 0; k < 400 && disable_effect < 0; k++) @(posedge clk);
    disable_watch = 1'b0;
    if (disable_effect < 0) begin
      error(name, "stall reason DISABLED not seen within 400 cycles of the disable write");
      disable_effect = cycle;
    end

    // Let the window's trace drain, then check it on both ports
    repeat (int'(setting("drain_cycles", 600))) @(posedge clk);
    for (int t = 0; t < 2; t++) begin
      completed[t] = scoreboard.windows_seen[t] > w;
      if (scoreboard.windows_seen[t] < w) begin
        error(name, $sformatf(
              "type %0d: %0d windows committed before window %0d was disabled",
              t,
              scoreboard.windows_seen[t],
              w
              ));
      end
      if (scoreboard.open_entries(t) != 0) begin
        error(name, $sformatf(
              "type %0d: %0d trace entries of window %0d and no marker %0d cycles after the disable",
              t,
              scoreboard.open_entries(
                  t
              ),
              scoreboard.windows_seen[t],
              setting(
                  "drain_cycles", 600
              )
              ));
      end
      if (scoreboard.windows_matched[t] != scoreboard.windows_seen[t]
          || scoreboard.windows_syndrome_ok[t] != scoreboard.windows_seen[t]) begin
        error(name, $sformatf(
              "type %0d: %0d windows seen, %0d matched, %0d syndrome-checked",
              t,
              scoreboard.windows_seen[t],
              scoreboard.windows_matched[t],
              scoreboard.windows_syndrome_ok[t]
              ));
      end
    end
    if (completed[0] != completed[1]) begin
      error(name, $sformatf("window %0d committed on the %s port only", w, completed[0] ? "X" : "Z"
            ));
    end

    // Place the disable against the window's first entry, or its expected one if abandoned
    first = -1;
    last  = -1;
    for (int t = 0; t < 2; t++) begin
      if (scoreboard.window_start[t].size() > w
          && (first < 0 || scoreboard.window_start[t][w] < first)) begin
        first = scoreboard.window_start[t][w];
      end
    end
    if (completed[0] && completed[1]) begin
      last = scoreboard.marker_cycle[0][w];
      if (scoreboard.marker_cycle[1][w] > last) last = scoreboard.marker_cycle[1][w];
    end
    if (sweep_calibrate) begin
      if (first < 0) begin
        error(name, $sformatf("window %0d did not commit before the calibration disable", w));
      end else begin
        sweep_first = first - origin;
        sweep_end   = last - origin;
      end
      sweep_previous = -1;
      if (w > 0 && scoreboard.marker_cycle[0].size() >= w && scoreboard.marker_cycle[1].size() >= w)
      begin
        sweep_previous = scoreboard.marker_cycle[0][w-1] - origin;
        if (scoreboard.marker_cycle[1][w-1] - origin > sweep_previous) begin
          sweep_previous = scoreboard.marker_cycle[1][w-1] - origin;
        end
      end
      sweep_latency = disable_effect - issue;
      offset        = disable_effect - first;
      placement     = "after the markers";
    end else if (first >= 0 && last < 0) begin
      offset    = disable_effect - first;
      placement = "committed, trace cut off";
    end else if (first >= 0) begin
      offset    = disable_effect - first;
      placement = "committed";
      if (last - first > sweep_end - sweep_first + 8) begin
        error(name, $sformatf(
              "window %0d took %0d cycles from its first entry to its last marker, %0d without the disable",
              w,
              last - first,
              sweep_end - sweep_first
              ));
      end
    end else begin
      offset    = disable_effect - (origin + sweep_shift + sweep_first);
      placement = "abandoned, offset from the expected first entry";
    end
    if (!sweep_calibrate) sweep_hit[int'(offset)] = 1'b1;
    sweep_offset = offset;

    // A request answered OK proves the commit, so the window's trace must be there
    for (int k = 0; k < 2000 && !sequencer.all_answered(); k++) @(posedge clk);
    if (!sequencer.all_answered()) begin
      error(
          name, $sformatf(
          "%0d of %0d responses after the disable", sequencer.responses, sequencer.expect_tag.size()
          ));
    end else if (request < sequencer.responses && sequencer.response_status[request] == FF_OK
                 && !(completed[0] && completed[1])) begin
      error(name, $sformatf(
            "the request for a round of window %0d was answered OK, but the window's trace never left",
            w
            ));
    end
    check_reg(REG_STATUS, 32'h0000_00A0, 32'h0000_01FD, "STATUS after the disable");
    measuring      = 1'b0;
    disabled_phase = 1'b1;
    $display(
        "[%s] pass %0d: disable %0d cycles from window %0d's first trace entry (target %0d, frames delayed %0d), %s; window trace %0d to %0d after the frames' start",
        name, sweep_pass, offset, w, sweep_calibrate ? offset : sweep_target,
        sweep_calibrate ? 0 : sweep_shift, placement, first < 0 ? -1 : first - origin - sweep_shift,
        last < 0 ? -1 : last - origin - sweep_shift);
  endtask

  // Disable sweep. Experiment 0 runs once to time its window, then once per disable offset.

  // Start with the timing pass
  function automatic void sweep_start();
    sweep_hit.delete();
    sweep_pass      = 0;
    sweep_shift     = 0;
    sweep_calibrate = 1'b1;
  endfunction

  // Offsets from 12 cycles before the trace on are all taken. Earlier ones, which reach back
  // into the decode, are taken every sweep_step cycles.
  function automatic logic sweep_required(int offset);
    return offset >= -12 || (offset - sweep_low) % sweep_step == 0;
  endfunction

  // A strided offset counts as reached by a pass that lands within half a step of it
  function automatic logic sweep_reached(int offset);
    if (offset >= -12) return sweep_hit.exists(offset);
    for (int near = offset - sweep_step / 2; near <= offset + (sweep_step - 1) / 2; near++) begin
      if (near < -12 && sweep_hit.exists(near)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic sweep_open(int offset);
    return sweep_required(offset) && !sweep_reached(offset);
  endfunction

  // Choose the next pass after one has run, or report the sweep and return 0
  function automatic logic sweep_next();
    int    tries;
    int    missing;
    int    required;
    string text;
    if (sweep_calibrate) begin
      sweep_calibrate = 1'b0;
      if (sweep_first < 0) return 1'b0;
      sweep_low = -int'(setting("sweep_before", 12));

      // Reach back to just after the previous window's last marker, through the window's
      // whole decode, which the ports do not show
      if (setting("sweep_from_previous", 0) != 0 && sweep_previous >= 0) begin
        sweep_low = -int'(sweep_first - sweep_previous) + 8;
      end
      sweep_high  = int'(sweep_end - sweep_first) + int'(setting("sweep_after", 2));
      sweep_step  = int'(setting("sweep_step", 1));
      sweep_limit = 0;
      for (int offset = sweep_low; offset <= sweep_high; offset++) begin
        if (sweep_required(offset)) sweep_limit += 3;
      end
      sweep_limit += 10;
      $display(
          "[%s] window trace from cycle %0d to %0d after the enable; disable from offset %0d to %0d, at most %0d passes",
          name, sweep_first, sweep_end, sweep_low, sweep_high, sweep_limit);
      sweep_tries.delete();
    end else begin
      // Move the disable by the last miss, since the write's latency depends on the APB phase
      if (sweep_offset < sweep_target) sweep_nudge++;
      else if (sweep_offset > sweep_target) sweep_nudge--;
    end

    sweep_pass++;
    if (sweep_pass <= sweep_limit) begin
      sweep_target = sweep_low;
      while (sweep_target <= sweep_high && !sweep_open(sweep_target)) sweep_target++;
      if (sweep_target <= sweep_high) begin
        // Delay the frames of a missed target by a few core cycles. The APB clock admits
        // the write on its own edges, which fall on about one core cycle in three.
        tries = sweep_tries.exists(sweep_target) ? sweep_tries[sweep_target] : 0;
        sweep_tries[sweep_target] = tries + 1;
        sweep_shift = tries % 16;
        return 1'b1;
      end
    end

    missing = 0;
    text    = "";
    for (int offset = sweep_low; offset <= sweep_high; offset++) begin
      if (sweep_open(offset)) begin
        missing++;
        text = {text, $sformatf(" %0d", offset)};
      end
    end
    required = 0;
    for (int offset = sweep_low; offset <= sweep_high; offset++) required += sweep_required(offset);
    $display("[%s] disable sweep: %0d passes, %0d of %0d offsets reached", name, sweep_pass - 1,
             required - missing, required);
    if (missing != 0) error(name, $sformatf("disable offsets never reached:%s", text));
    return 1'b0;
  endfunction

  // One experiment

  function automatic string end_state();
    return $sformatf(
        "frames %0d of %0d, responses %0d of %0d, windows X %0d Z %0d of %0d, final %0b%0b, patch_lost %0b",
        readout.frame_index,
        readout.frame_count,
        sequencer.responses,
        sequencer.expect_tag.size(),
        scoreboard.windows_seen[0],
        scoreboard.windows_seen[1],
        scoreboard.expected_windows(
            0
        ),
        scoreboard.final_seen[0],
        scoreboard.final_seen[1],
        patch_lost
    );
  endfunction

  task automatic run_experiment(int experiment);
    string         base;
    int            d;
    int            init_basis;
    int            final_basis;
    longint        final_round;
    longint        expect_lost;
    logic   [31:0] config_value;
    longint        watchdog;
    string         action;
    logic   [31:0] data;
    logic   [31:0] depth_register;
    int            errors_before;

    base          = $sformatf("%se%0d", PREFIX, experiment);
    errors_before = error_count;

    // End the table actions of an experiment that was cut short
    actions_stop  = 1'b1;
    wait (actions_done);
    actions_stop = 1'b0;
    read_config({base, ".cfg"});
    read_actions({base, ".actions"});
    d           = int'(setting("distance", 11));
    init_basis  = int'(setting("init_basis", 0));
    final_basis = int'(setting("final_basis", 0));
    final_round = setting("final_round", -1);
    expect_lost = setting("expect_lost", 0);
    watchdog    = setting("watchdog", 400000);
    case (setting(
        "action", 0
    ))
      1:       action = "core_reset";
      2:       action = "apb_reset";
      3:       action = "disable";
      4:       action = "trace_disable";
      default: action = "none";
    endcase
    $display("[%s] experiment %0d: d=%0d init basis %0d final basis %0d final round %0d, action %s",
             name, experiment, d, init_basis, final_basis, final_round, action);

    // Load the stimulus and the expected results
    readout.load({base, ".frames"});
    sequencer.load_requests({base, ".req"});
    sequencer.load_responses({base, ".ff"});
    scoreboard.load_geometry({base, ".geom"}, d);
    scoreboard.load_events({base, ".events"});
    scoreboard.load_trace({base, ".trace"});
    $display("[%s] %0d frames, %0d requests, %0d windows expected", name, readout.frame_count,
             sequencer.request_count, scoreboard.expected_windows(0));

    // Leave corrections and outcomes to the checker when the copy point is decided at run time
    scoreboard.compare_entries = setting("deferred", 0) == 0;
    scoreboard.check_gen       = setting("free_generation", 0) == 0;
    sequencer.check_outcome    = setting("deferred", 0) == 0;
    if (dump_fd != 0) $fdisplay(dump_fd, "X %0d %0d %0d", experiment, d, cycle);

    if (setting("register_checks", 0) != 0) check_register_access();

    // Configure while disabled
    config_value                   = 32'(setting("initial_distance", d)) | (32'(init_basis) << 4);
    config_value[CONFIG_CORRELATE] = setting("correlate", 0) != 0;
    write_reg(REG_CONFIG, config_value);
    foreach (write_addr[k]) write_reg(write_addr[k], write_data[k]);

    // Set the budget just above the previous experiment's longest decode, which decoded the
    // same window in one pass, so that only the second pass can run past it. A negative
    // margin needs budget_from_previous.
    budget_chained = setting("budget_margin", -1) >= 0 || setting("budget_from_previous", 0) != 0;
    if (budget_chained) begin
      if (last_decode_max <= 0) begin
        error(name, "no decode time of a previous experiment to set WINDOW_BUDGET from");
      end
      write_reg(REG_WINDOW_BUDGET, 32'(last_decode_max + setting("budget_margin", 0)));
      $display("[%s] WINDOW_BUDGET %0d, the previous maximum decode time %0d plus %0d", name,
               last_decode_max + setting("budget_margin", 0), last_decode_max, setting(
               "budget_margin", 0));
    end
    write_reg(REG_CTRL, 32'h2);
    write_reg(REG_IRQ_STATUS, 32'h3F);
    run_actions("start");

    // Start the models and enable
    scoreboard.start(init_basis, final_basis, final_round);
    sequencer.start(setting("tinj", 1) != 0, int'(setting("tinj_idle", 40)), int'(setting(
                    "rsp_stall_percent", 20)), int'(setting("spacing_1", 80)), int'(setting(
                    "spacing_2", 160)), int'(setting("spacing_3", 320)), int'(setting(
                    "spacing_4", 640)));
    depth_estimate    = 0;
    throttle_rise     = setting("throttle_rise", 64);
    burst_end_round   = int'(setting("burst_end_round", -1));
    cross_cycle       = -1;
    level_cycle       = -1;
    early_level_cycle = -1;
    release_cycle     = -1;
    return_cycle      = -1;
    level_up          = 1'b0;
    level_falls.delete();
    burst_end_cycle   = -1;
    poll_peak         = 0;
    poll_cycle.delete();
    poll_depth_value.delete();
    foreach (stall_reasons[k]) stall_reasons[k] = 0;
    lost_watch             = setting("lost_checks", 0) != 0;
    link_watch             = setting("measure", 0) == 5;
    lost_cycle             = -1;
    lost_failure           = "";
    lost_read_done         = !lost_watch;
    first_frame_cycle      = -1;
    link_release_cycle     = -1;
    no_link_cycles         = 0;
    held_request_cycles    = 0;
    link_failure           = "";
    disabled_phase         = 1'b0;
    enable_cycle           = -1;
    enable_watch           = 1'b1;
    sequencer.lost_allowed = setting("lost_allowed", 0) != 0;
    budget_write_start     = -1;
    budget_write_end       = -1;
    budget_window          = -1;
    write_ctrl(32'(setting("enable_ctrl", 1)));
    if (dump_fd != 0) $fdisplay(dump_fd, "N %0d %0d", cycle, generation);
    origin            = cycle;
    sequencer.enabled = 1'b1;
    readout.start(origin + ((action == "trace_disable") ? sweep_shift : 0), int'(setting(
                  "gap_percent", 10)));
    measuring = 1'b1;
    if (setting("measure", 0) == 2) begin
      polling = 1'b1;
      fork
        poll_depth({base, ".depth"});
      join_none
    end
    if (setting("pair_registers", 0) != 0) begin
      polling = 1'b1;
      fork
        poll_pairs(int'(setting("pair_registers", 0)));
      join_none
    end
    if (setting("launch_checks", 0) != 0) begin
      polling = 1'b1;
      fork
        watch_commits();
      join_none
    end
    if (lost_watch) begin
      fork
        read_at_loss();
      join_none
    end
    actions_stop = 1'b0;
    actions_done = 1'b0;
    fork
      run_actions("run");
    join_none

    // Resets in mid-traffic end the experiment
    if (action != "none") begin
      wait (cycle >= origin + setting("action_at", 1000));
      if (setting("action_phase", 0) != 0) begin
        wait_phase(int'(setting("phase_probe", 0)), int'(setting("action_phase", 0)), int'(setting(
                   "phase_since", 0)), watchdog);
      end
      if (action == "core_reset") begin
        core_reset_action(experiment);
        measuring = 1'b0;
        $display("[%s] experiment %0d cut by the core reset, %0d windows checked before it", name,
                 experiment, scoreboard.windows_seen[0]);
        return;
      end
      if (action == "apb_reset") apb_reset_action();
    end

    if (action == "disable") begin
      disable_action(experiment, watchdog);
      return;
    end
    if (action == "trace_disable") begin
      trace_disable_action(experiment, watchdog);
      return;
    end

    // Wait for the end of the experiment
    forever begin
      @(posedge clk);
      if (readout.all_sent() && sequencer.all_answered() && actions_done
          && ((expect_lost == 0 && scoreboard.final_seen[0] && scoreboard.final_seen[1])
              || (expect_lost != 0 && patch_lost === 1'b1))) begin
        break;
      end
      if (scoreboard.final_seen[0] && scoreboard.final_seen[1]) sequencer.final_gate = 1'b1;
      if (cycle - origin > watchdog) begin
        error(name, $sformatf("watchdog after %0d cycles: %s", watchdog, end_state()));
        break;
      end
    end
    if (lost_watch && lost_cycle < 0) begin
      error(name, "patch lost never rose");
      lost_watch = 1'b0;
    end
    wait (lost_read_done);
    sequencer.stop_injection();
    polling = 1'b0;
    for (int k = 0; k < 4000 && tinj_req; k++) @(posedge clk);
    if (tinj_req) sequencer.withdraw_injection();
    wait (!pair_busy && !commit_busy);
    repeat (100) @(posedge clk);
    measuring = 1'b0;
    $display("[%s] experiment %0d ended at cycle %0d after %0d cycles: %s", name, experiment,
             cycle, cycle - origin, end_state());

    // Final outcome and state
    if (!actions_done) begin
      error(name, $sformatf(
            "table action %0d (%s %0d %s) never ran",
            action_next,
            action_when[action_next],
            action_at_value[action_next],
            action_name[action_next]
            ));
      actions_stop = 1'b1;
      wait (actions_done || action_next >= action_when.size());
    end
    if (dump_fd != 0) begin
      read_reg(REG_FINAL_OUTCOME, data);
      $fdisplay(dump_fd, "O %0d", data);
      foreach (readout.round_accept[r]) $fdisplay(dump_fd, "L %0d %0d", r, readout.round_accept[r]);
    end
    if (setting("final_valid", 0) != 0) begin
      check_reg(REG_FINAL_OUTCOME, 32'h1 | (32'(setting("final_basis_out", 0)) << 1) | (32'(setting(
                "final_outcome", 0)) << 2) | (32'(setting("final_raw", 0)) << 3), setting(
                "deferred", 0) != 0 ? 32'hB : 32'hF, "FINAL_OUTCOME");
    end
    if (setting("logical", -1) >= 0) begin
      read_reg(REG_FINAL_OUTCOME, data);
      if (data[2] !== setting("logical", 0)) begin
        error(name, $sformatf(
              "logical error: final outcome %0d, prepared state %0d", data[2], setting("logical", 0)
              ));
      end
    end
    if (expect_lost == 0) begin
      check_reg(REG_STATUS, 32'h9, 32'h1D, "STATUS at the end");
      check_reg(REG_COMMIT_ROUND, 32'(final_round), 32'hFFFF_FFFF, "COMMIT_ROUND");
    end else begin
      check_reg(REG_STATUS, 32'h31 | (32'(REASON_LOST) << 6), 32'h1F5, "STATUS after patch lost");
      check_reg(REG_LOST_CAUSE, 32'(expect_lost), 32'h1F, "LOST_CAUSE");
    end
    foreach (check_addr[k]) check_reg(check_addr[k], check_value[k], check_mask[k], check_name[k]);
    if (setting("register_checks", 0) != 0) check_interrupt();
    check_reg(REG_GRANTS, 32'(sequencer.grants), 32'hFFFF_FFFF, "GRANTS");
    check_reg(REG_FF_REQUESTS, 32'(sequencer.request_accept.size()), 32'hFFFF_FFFF, "FF_REQUESTS");
    read_reg(REG_DECODE_TIME, data);
    if (!budget_chained) last_decode_max = longint'(data[31:16]);
    read_reg(REG_QUEUE_DEPTH, depth_register);
    $display(
        "[%s] DECODE_TIME average %0d maximum %0d, queue peak %0d, %0d grants, stall in %0d cycles",
        name, data[15:0], data[31:16], depth_register[24:16], sequencer.grants,
        sequencer.stall_cycles);
    $display("[%s] link held off by tready in %0d cycles", name, readout.stall_cycles);

    check_windows();
    if (sequencer.responses != sequencer.expect_tag.size()) begin
      error(name, $sformatf(
            "%0d feed-forward responses, %0d expected",
            sequencer.responses,
            sequencer.expect_tag.size()
            ));
    end
    if (lost_watch) check_after_loss(d);
    lost_watch = 1'b0;
    if (setting("no_backlog_stall", 0) != 0) begin
      $display("[%s] stall for DEPTH in %0d cycles, for TIME in %0d", name,
               stall_reasons[REASON_DEPTH], stall_reasons[REASON_TIME]);
      if (stall_reasons[REASON_DEPTH] != 0 || stall_reasons[REASON_TIME] != 0) begin
        error(name, "the run was meant to be free of backlog stalls");
      end
    end

    // Scenario measurements
    if (setting("measure", 0) == 1) report_rate(d, final_round);
    if (setting("measure", 0) == 2) report_burst(d, final_round, depth_register);
    if (setting("measure", 0) == 3) begin
      $display(
          "[%s] stall with a feed-forward request outstanding in %0d cycles, reasons DEPTH %0d TIME %0d",
          name, sequencer.stall_with_request, stall_reasons[REASON_DEPTH],
          stall_reasons[REASON_TIME]);
      if (sequencer.stall_with_request == 0) begin
        error(name, "stall never rose while a feed-forward request was outstanding");
      end
    end

    if (setting("measure", 0) == 4) begin
      $display("[%s] stall for TIME in %0d cycles", name, stall_reasons[REASON_TIME]);
      if (stall_reasons[REASON_TIME] == 0) error(name, "stall reason TIME never seen");
    end

    if (setting("measure", 0) == 5) check_link_start();
    if (setting("pair_registers", 0) != 0) report_pairs(int'(setting("pair_registers", 0)));
    if (setting("launch_checks", 0) != 0) check_launch_spacing(d, final_round);
    if (setting("budget_slack", -1) >= 0) check_budget(d, final_round);

    // Disable, which takes a pending table copy
    write_ctrl(32'h0);
    if (dump_fd != 0) $fdisplay(dump_fd, "D %0d", cycle);
    repeat (8) @(posedge clk);
    disabled_phase = 1'b1;
    check_table_status(generation, 0, "after the disable");
    run_actions("end");
    if (action_next < action_when.size()) begin
      error(name, $sformatf("%0d table actions left at the end", action_when.size() - action_next));
    end
    $display("[%s] experiment %0d: %0d windows per type checked, %0d responses, %0d errors", name,
             experiment, scoreboard.windows_seen[0], sequencer.responses,
             error_count - errors_before);
  endtask

  // Test flow

  initial begin
    logic sweeping;
    int   experiment;
    read_test({PREFIX, "test.cfg"});
    read_tables({PREFIX, "tables"});
    $display("[%s] scenario %s, %0d experiments", name, scenario, experiments);

    // Reset the core for longer than four pclk cycles
    repeat (3) @(posedge clk);
    scoreboard.armed = 1'b1;
    pulse_core_reset(16);
    wait (presetn === 1'b1);
    wait_ready(enable_during_init);
    check_reset_registers();
    disabled_phase = 1'b1;

    // Run every experiment from this one call. Verilator inlines a task at each call, and
    // each copy of run_experiment adds minutes to the C++ compile of the coverage builds.
    sweeping       = scenario == "trace_disable";
    if (sweeping) sweep_start();
    experiment = sweeping ? 1 : 0;
    while (sweeping || experiment < experiments) begin
      run_experiment(sweeping ? 0 : experiment);
      if (sweeping) sweeping = sweep_next();
      else experiment++;
    end
    if (experiments == 0) error(name, "no experiment to run");
    finished = 1'b1;
  end

endmodule
