// Backlog monitor testbench

module tb_monitor;
  import amb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned LEVEL_LATENCY = 2;
  localparam int unsigned CYCLE_MAX = (1 << CYCLE_W) - 1;
  localparam int unsigned REASONS = 7;

  logic                                             clk = 1'b0;
  logic                                             rst_n = 1'b0;

  // DUT inputs
  logic                                             enable = 1'b0;
  logic                                             initializing = 1'b1;
  logic                                             start = 1'b0;
  logic                                             first_round = 1'b0;
  logic          [        DEPTH_W-1:0]              depth = '0;
  logic                                             launch = 1'b0;
  logic                                             commit = 1'b0;
  logic          [    LOST_CAUSES-1:0]              lost_event = '0;
  logic          [         DIST_W-1:0]              distance = 4'd11;
  logic          [        CYCLE_W-1:0]              round_period = 16'd80;
  logic          [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] throttle_rise;
  logic          [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] throttle_release;
  logic          [THROTTLE_LEVELS-1:0][CYCLE_W-1:0] grant_spacing;
  logic          [        CYCLE_W-1:0]              rate_hyst = 16'd80;
  logic          [    AVG_SHIFT_W-1:0]              avg_shift = 3'd3;
  logic          [        DEPTH_W-1:0]              stall_depth_rise = 9'd224;
  logic          [        DEPTH_W-1:0]              stall_depth_release = 9'd160;
  logic          [        CYCLE_W-1:0]              stall_time = 16'd8000;
  logic                                             tinj_req = 1'b0;

  // DUT outputs
  logic                                             tinj_grant;
  logic          [     THROTTLE_W-1:0]              throttle_level;
  logic                                             stall;
  stall_reason_e                                    stall_reason;
  logic                                             patch_lost;
  logic          [    LOST_CAUSES-1:0]              lost_cause;
  logic          [        CYCLE_W-1:0]              avg_decode;
  logic          [        CYCLE_W-1:0]              max_decode;
  logic          [        DEPTH_W-1:0]              peak_depth;

  // Bookkeeping
  string                                            test_name;
  int                                               errors = 0;
  int                                               checks = 0;
  int                                               cycle = 0;
  int                                               grants = 0;
  int                                               stalled_requests = 0;
  int                                               request_mode = 0;
  int                                               grant_mark = 0;

  amb_monitor u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_enable             (enable),
      .i_initializing       (initializing),
      .i_start              (start),
      .i_first_round        (first_round),
      .i_depth              (depth),
      .i_window_launch      (launch),
      .i_window_commit      (commit),
      .i_lost_event         (lost_event),
      .i_distance           (distance),
      .i_round_period       (round_period),
      .i_throttle_rise      (throttle_rise),
      .i_throttle_release   (throttle_release),
      .i_grant_spacing      (grant_spacing),
      .i_rate_hyst          (rate_hyst),
      .i_avg_shift          (avg_shift),
      .i_stall_depth_rise   (stall_depth_rise),
      .i_stall_depth_release(stall_depth_release),
      .i_stall_time         (stall_time),
      .i_tinj_req           (tinj_req),
      .o_tinj_grant         (tinj_grant),
      .o_throttle_level     (throttle_level),
      .o_stall              (stall),
      .o_stall_reason       (stall_reason),
      .o_patch_lost         (patch_lost),
      .o_lost_cause         (lost_cause),
      .o_avg_decode         (avg_decode),
      .o_max_decode         (max_decode),
      .o_peak_depth         (peak_depth)
  );

  always #6.25ns clk = ~clk;

  // Reference model, one update per clock edge

  // State as seen during the current cycle
  int                       model_period_seen = 0;
  bit                       model_depth_ask       [THROTTLE_LEVELS];
  bit                       model_rate_ask;
  bit                       model_elapsed_ask;
  int                       model_level_pipe      [  LEVEL_LATENCY];
  bit                       model_running;
  int                       model_launch_cycle;
  int                       model_avg;
  int                       model_max;
  int                       model_peak;
  bit                       model_lost;
  bit     [LOST_CAUSES-1:0] model_cause;
  bit                       model_linked;
  bit                       model_depth_stall;
  bit                       model_time_stall;
  bit                       model_stall;
  int                       model_reason;
  bit                       model_grant;
  longint                   model_last_grant;

  function automatic bit hysteresis(bit held, bit above, bit below);
    return above ? 1'b1 : (below ? 1'b0 : held);
  endfunction

  function automatic int elapsed_now();
    longint value;
    if (!model_running) begin
      return 0;
    end
    value = cycle - model_launch_cycle;
    return (value > CYCLE_MAX) ? CYCLE_MAX : int'(value);
  endfunction

  task automatic model_reset();
    foreach (model_depth_ask[level]) model_depth_ask[level] = 1'b0;
    model_rate_ask    = 1'b0;
    model_elapsed_ask = 1'b0;
    foreach (model_level_pipe[stage]) model_level_pipe[stage] = 0;
    model_running      = 1'b0;
    model_launch_cycle = 0;
    model_avg          = 0;
    model_max          = 0;
    model_peak         = 0;
    model_lost         = 1'b0;
    model_cause        = '0;
    model_linked       = 1'b0;
    model_depth_stall  = 1'b0;
    model_time_stall   = 1'b0;
    model_stall        = 1'b1;
    model_reason       = STALL_DISABLED;
    model_grant        = 1'b0;
    model_last_grant   = -(1 << 20);
  endtask

  task automatic expect_equal(string what, longint seen, longint expected);
    checks++;
    if (seen != expected) begin
      errors++;
      if (errors <= 30) begin
        $error("cycle %0d: %s is %0d, model %0d", cycle, what, seen, expected);
      end
    end
  endtask

  // Compare this cycle's outputs, then step the model on this cycle's inputs
  always @(posedge clk) begin
    int               elapsed;
    int               t;
    int               level_asked;
    int               level_now;
    int               spacing;
    bit [REASONS-1:0] cause;
    bit               lost_next;
    bit               linked_next;
    bit               running_next;
    bit               abandon;
    int               peak_now;

    // Stop a hung run
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end

    if (rst_n) begin
      expect_equal("throttle level", throttle_level, model_level_pipe[LEVEL_LATENCY-1]);
      expect_equal("stall", stall, model_stall);
      expect_equal("stall reason", stall_reason, model_reason);
      expect_equal("grant", tinj_grant, model_grant);
      expect_equal("patch lost", patch_lost, model_lost);
      expect_equal("lost cause", lost_cause, model_cause);
      expect_equal("average decode", avg_decode, model_avg);
      expect_equal("maximum decode", max_decode, model_max);
      // The peak since enable includes this cycle's depth, which a read returns beside it
      peak_now = start ? int'(depth) : ((int'(depth) > model_peak) ? int'(depth) : model_peak);
      expect_equal("peak depth", peak_depth, peak_now);
      if (peak_depth < depth) begin
        errors++;
        $error("cycle %0d: peak depth %0d below depth %0d", cycle, peak_depth, depth);
      end
      if (tinj_grant && stall) begin
        errors++;
        $error("cycle %0d: grant while stall is high", cycle);
      end
    end

    if (!rst_n) begin
      model_reset();
    end else begin
      level_now = model_level_pipe[LEVEL_LATENCY-1];
      elapsed   = elapsed_now();

      // Compare thresholds of this cycle
      for (int level = 0; level < THROTTLE_LEVELS; level++) begin
        model_depth_ask[level] = hysteresis(model_depth_ask[level], depth >= throttle_rise[level],
                                            depth < throttle_release[level]);
      end
      model_rate_ask = hysteresis(
        model_rate_ask,
        model_avg >= model_period_seen,
        model_avg < model_period_seen - int'(rate_hyst)
      );
      model_elapsed_ask = hysteresis(
        model_elapsed_ask,
        elapsed >= model_period_seen,
        elapsed < model_period_seen - int'(rate_hyst)
      );
      level_asked = (model_rate_ask || model_elapsed_ask) ? 1 : 0;
      for (int level = 0; level < THROTTLE_LEVELS; level++) begin
        if (model_depth_ask[level]) begin
          level_asked = level + 1;
        end
      end
      for (int stage = LEVEL_LATENCY - 1; stage > 0; stage--) begin
        model_level_pipe[stage] = model_level_pipe[stage-1];
      end
      model_level_pipe[0] = level_asked;

      // Stall causes for the next cycle
      lost_next = enable && (model_lost || lost_event != '0);
      linked_next = enable && (model_linked || first_round);
      abandon = !enable || initializing || model_lost;
      running_next = !abandon && (launch || (model_running && !commit));
      model_time_stall = running_next && !commit &&
          (model_time_stall || (model_running && elapsed >= int'(stall_time)));
      model_depth_stall =
          hysteresis(model_depth_stall, depth >= stall_depth_rise, depth < stall_depth_release);
      cause = '0;
      cause[STALL_LOST] = lost_next;
      cause[STALL_DISABLED] = !enable;
      cause[STALL_INIT] = initializing;
      cause[STALL_NO_LINK] = enable && !linked_next;
      cause[STALL_DEPTH] = model_depth_stall;
      cause[STALL_TIME] = model_time_stall;
      model_reason = STALL_NONE;
      for (int code = 1; code < REASONS; code++) begin
        if (cause[code] && model_reason == STALL_NONE) begin
          model_reason = code;
        end
      end

      // Grant in the next cycle
      spacing = (level_now == 0) ? 0 : int'(grant_spacing[level_now-1]);
      model_grant = tinj_req && !model_grant && cause == '0 && (cycle + 1 - model_last_grant) >= spacing;
      if (model_grant) begin
        model_last_grant = cycle + 1;
      end
      model_stall = cause != '0;

      // Decode time, peak depth and causes
      if (commit) begin
        t         = elapsed;
        model_avg = model_avg + ((t - model_avg) >>> avg_shift);
        model_max = (t > model_max) ? t : model_max;
      end
      model_peak = (int'(depth) > model_peak) ? int'(depth) : model_peak;
      if (start) begin
        model_avg   = 0;
        model_max   = 0;
        model_peak  = int'(depth);
        model_cause = '0;
      end
      if (enable) begin
        model_cause = model_cause | lost_event;
      end
      model_lost   = lost_next;
      model_linked = linked_next;

      // Window in progress
      if (launch && !abandon) begin
        model_launch_cycle = cycle;
      end
      model_running = running_next;
    end

    // Register the window period
    model_period_seen = int'(distance) * int'(round_period);
  end

  // Sequencer: request held until granted

  always @(negedge clk) begin
    if (tinj_grant) begin
      grants++;
    end
    case (request_mode)
      0: ;
      1: tinj_req <= 1'b1;
      default: begin
        if (tinj_grant) begin
          tinj_req <= ($urandom_range(99) < 30);
        end else if (!tinj_req) begin
          tinj_req <= ($urandom_range(99) < 20);
        end
      end
    endcase
    if (tinj_req && stall) begin
      stalled_requests++;
    end
  end

  // Stimulus helpers, all driven on the falling edge

  task automatic step(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic pulse_launch();
    launch = 1'b1;
    step();
    launch = 1'b0;
  endtask

  task automatic pulse_commit();
    commit = 1'b1;
    step();
    commit = 1'b0;
  endtask

  task automatic pulse_lost(int cause);
    lost_event[cause] = 1'b1;
    step();
    lost_event = '0;
  endtask

  task automatic enable_instance();
    enable = 1'b1;
    start  = 1'b1;
    step();
    start = 1'b0;
  endtask

  task automatic bring_up();
    initializing = 1'b1;
    enable       = 1'b0;
    step(5);
    initializing = 1'b0;
    step(2);
    enable_instance();
    step(3);
    first_round = 1'b1;
    step();
    first_round = 1'b0;
    step(2);
  endtask

  task automatic default_thresholds();
    throttle_rise       = {9'd160, 9'd128, 9'd96, 9'd64};
    throttle_release    = {9'd144, 9'd112, 9'd80, 9'd48};
    grant_spacing       = {16'd640, 16'd320, 16'd160, 16'd80};
    stall_depth_rise    = 9'd224;
    stall_depth_release = 9'd160;
    stall_time          = 16'd8000;
    rate_hyst           = 16'd80;
    avg_shift           = 3'd3;
    distance            = 4'd11;
    round_period        = 16'd80;
  endtask

  // Direct checks, on the falling edge
  task automatic expect_now(string what, bit condition);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Cycles until the level equals the wanted value
  task automatic cycles_to_level(int wanted, int limit, output int taken);
    taken = 0;
    while (throttle_level != THROTTLE_W'(wanted) && taken <= limit) begin
      step();
      taken++;
    end
  endtask

  // Tests

  // Walk each level through its thresholds
  task automatic test_throttle();
    int taken;
    int worst = 0;
    $display("throttle: thresholds and hysteresis per level");
    request_mode = 2;
    for (int round = 0; round < 6; round++) begin
      if (round == 0) begin
        default_thresholds();
      end else begin
        for (int level = 0; level < THROTTLE_LEVELS; level++) begin
          throttle_rise[level]    = DEPTH_W'(20 + 50 * level + $urandom_range(30));
          throttle_release[level] = throttle_rise[level] - DEPTH_W'($urandom_range(1, 19));
        end
      end
      $display("throttle: round %0d rise %0d %0d %0d %0d release %0d %0d %0d %0d", round,
               throttle_rise[0], throttle_rise[1], throttle_rise[2], throttle_rise[3],
               throttle_release[0], throttle_release[1], throttle_release[2], throttle_release[3]);
      depth = '0;
      step(4);
      for (int level = 0; level < THROTTLE_LEVELS; level++) begin
        // Just below the rise threshold asks nothing new
        depth = throttle_rise[level] - 1'b1;
        step(4);
        expect_now($sformatf("level %0d below its rise", level + 1),
                   throttle_level == THROTTLE_W'(level));

        // Crossing the rise threshold raises the level within two cycles
        depth = throttle_rise[level];
        cycles_to_level(level + 1, 10, taken);
        expect_now($sformatf("level %0d rose in %0d cycles", level + 1, taken),
                   taken <= LEVEL_LATENCY);
        worst = (taken > worst) ? taken : worst;

        // Between release and rise the level holds
        depth = throttle_release[level];
        step(6);
        expect_now($sformatf("level %0d held at its release value", level + 1),
                   throttle_level == THROTTLE_W'(level + 1));
        depth = throttle_rise[level] - 1'b1;
        step(3);
      end
      for (int level = THROTTLE_LEVELS - 1; level >= 0; level--) begin
        depth = throttle_release[level];
        step(4);
        expect_now($sformatf("level %0d held going down", level + 1),
                   throttle_level == THROTTLE_W'(level + 1));
        depth = throttle_release[level] - 1'b1;
        cycles_to_level(level, 10, taken);
        expect_now($sformatf("level %0d released in %0d cycles", level + 1, taken),
                   taken <= LEVEL_LATENCY);
        worst = (taken > worst) ? taken : worst;
      end

      // Random walk of depth
      for (int beat = 0; beat < 2000; beat++) begin
        if ($urandom_range(9) == 0) begin
          depth = DEPTH_W'($urandom_range(256));
        end else if (depth > 0 && $urandom_range(1)) begin
          depth = depth - 1'b1;
        end else if (depth < 256) begin
          depth = depth + 1'b1;
        end
        step();
      end
    end
    $display("throttle: worst level change %0d cycles after the depth crossed", worst);
    depth = '0;
    step(4);
  endtask

  // Hold a request and measure the spacing at each level
  task automatic test_grant();
    int level_depth[THROTTLE_LEVELS+1];
    int first;
    int previous;
    int gap;
    int wanted;
    $display("grant: spacing per level");
    default_thresholds();
    stall_depth_rise = 9'd300;
    for (int pass = 0; pass < 3; pass++) begin
      if (pass > 0) begin
        for (int level = 0; level < THROTTLE_LEVELS; level++) begin
          grant_spacing[level] = CYCLE_W'($urandom_range(0, 40));
        end
      end
      level_depth = '{0, 70, 100, 130, 170};
      for (int level = 0; level <= THROTTLE_LEVELS; level++) begin
        depth        = DEPTH_W'(level_depth[level]);
        request_mode = 0;
        tinj_req     = 1'b0;
        step(4);
        expect_now($sformatf("level %0d reached", level), throttle_level == THROTTLE_W'(level));
        wanted       = (level == 0) ? 2 : int'(grant_spacing[level-1]);
        wanted       = (wanted < 2) ? 2 : wanted;
        request_mode = 1;
        first        = -1;
        previous     = -1;
        for (int count = 0; count < 6; count++) begin
          while (!tinj_grant) step();
          if (previous >= 0) begin
            gap = cycle - previous;
            expect_now($sformatf("level %0d grant gap %0d, wanted %0d", level, gap, wanted),
                       gap == wanted);
          end else begin
            first = cycle;
          end
          previous = cycle;
          step();
        end
        $display("grant: level %0d spacing %0d cycles", level, wanted);
      end
    end
    request_mode = 0;
    tinj_req     = 1'b0;
    depth        = '0;
    step(4);

    // Level 0 grants on the cycle after the request
    step(700);
    request_mode = 0;
    tinj_req     = 1'b1;
    step();
    expect_now("level 0 grant on the cycle after the request", tinj_grant);
    tinj_req = 1'b0;
    step(2);
  endtask

  function automatic int grants_since_mark();
    return grants - grant_mark;
  endfunction

  // Walk every stall cause through its rise and release
  task automatic test_stall();
    $display("stall: causes, release conditions and priority");
    default_thresholds();
    request_mode = 1;
    stall_time   = 16'd50;
    step(2);
    expect_now("disabled after reset", stall && stall_reason == STALL_DISABLED);
    initializing = 1'b1;
    step(3);
    expect_now("disabled wins over init", stall_reason == STALL_DISABLED);
    initializing = 1'b0;
    step(3);
    expect_now("disabled alone", stall_reason == STALL_DISABLED);
    enable_instance();
    step();
    expect_now("no link after enable", stall && stall_reason == STALL_NO_LINK);
    step(10);
    expect_now("no grant before round 0", grants == 0);
    first_round = 1'b1;
    step();
    first_round = 1'b0;
    step();
    expect_now("no cause after round 0", !stall && stall_reason == STALL_NONE);

    // Depth stall with its own hysteresis
    depth = stall_depth_rise - 1'b1;
    step(3);
    expect_now("depth below its rise", !stall);
    depth = stall_depth_rise;
    step(2);
    expect_now("depth stall", stall && stall_reason == STALL_DEPTH);
    depth = stall_depth_release;
    step(3);
    expect_now("depth stall held", stall_reason == STALL_DEPTH);
    depth = stall_depth_release - 1'b1;
    step(2);
    expect_now("depth stall released", !stall);
    depth = 9'd10;

    // Time stall until the window commits
    pulse_launch();
    step(40);
    expect_now("no time stall yet", !stall);
    step(20);
    expect_now("time stall", stall && stall_reason == STALL_TIME);
    depth = stall_depth_rise;
    step(2);
    expect_now("depth outranks time", stall_reason == STALL_DEPTH);
    depth = 9'd10;
    step(30);
    expect_now("time stall held", stall_reason == STALL_TIME);
    pulse_commit();
    step();
    expect_now("time stall released by the commit", !stall);

    // Patch lost is sticky and collects causes
    for (int cause = 0; cause < LOST_CAUSES; cause++) begin
      pulse_lost(cause);
      step(3);
      expect_now("patch lost", patch_lost && stall && stall_reason == STALL_LOST);
      expect_now("cause recorded", lost_cause[cause]);
    end
    expect_now("every cause recorded", lost_cause == '1);
    depth = stall_depth_rise;
    step(20);
    expect_now("lost outranks depth", stall_reason == STALL_LOST);
    depth  = 9'd0;
    enable = 1'b0;
    step(2);
    expect_now("disable clears patch lost", !patch_lost && stall_reason == STALL_DISABLED);
    expect_now("causes kept after disable", lost_cause == '1);
    enable_instance();
    step();
    expect_now("causes cleared at enable", lost_cause == '0);
    expect_now("no link again", stall_reason == STALL_NO_LINK);
    first_round = 1'b1;
    step();
    first_round = 1'b0;
    step(2);

    // A request in the cycle stall rises is not granted
    request_mode = 0;
    tinj_req     = 1'b0;
    step(4);
    grant_mark = grants;
    depth      = stall_depth_rise;
    tinj_req   = 1'b1;
    step(4);
    expect_now("no grant as stall rises", grants_since_mark() == 0);
    tinj_req = 1'b0;
    depth    = '0;
    step(4);
    $display("stall: %0d requests seen while stalled", stalled_requests);
  endtask

  // Decode-time average, maximum, rate and elapsed levels
  task automatic test_rate();
    int length;
    $display("rate: decode-time average and window period");
    default_thresholds();
    distance     = 4'd3;
    round_period = 16'd40;
    rate_hyst    = 16'd20;
    stall_time   = 16'd60000;
    request_mode = 2;
    step(2);
    for (int shift = 0; shift < 8; shift++) begin
      avg_shift = AVG_SHIFT_W'(shift);
      for (int window = 0; window < 12; window++) begin
        length = $urandom_range(60, 160);
        pulse_launch();
        step(length - 1);
        pulse_commit();
        step($urandom_range(1, 6));
      end
      $display("rate: shift %0d average %0d maximum %0d level %0d", shift, avg_decode, max_decode,
               throttle_level);
    end

    // A long window asks for level 1 while it runs
    avg_shift = 3'd0;
    pulse_launch();
    step(30);
    pulse_commit();
    step(4);
    expect_now("short windows leave level 0", throttle_level == 0);
    pulse_launch();
    step(125);
    expect_now("elapsed past the period asks level 1", throttle_level == 1);
    pulse_commit();
    step(4);
    expect_now("average past the period holds level 1", throttle_level == 1);
    pulse_launch();
    step(105);
    pulse_commit();
    step(4);
    expect_now("average inside the hysteresis holds level 1", throttle_level == 1);
    pulse_launch();
    step(30);
    pulse_commit();
    step(4);
    expect_now("average below the release drops level 1", throttle_level == 0);

    // Peak depth and a new start
    enable = 1'b0;
    step(3);
    enable_instance();
    step(2);
    depth = 9'd77;
    step(2);
    depth = 9'd12;
    step(3);
    expect_now("peak depth", peak_depth == 9'd77);
    depth = 9'd78;
    #1ns;
    expect_now("new peak beside its depth", peak_depth == 9'd78);
    step(2);
    expect_now("peak depth held", peak_depth == 9'd78);
    enable = 1'b0;
    step(3);
    enable_instance();
    step(2);
    expect_now("start clears the maximum", max_decode == 0 && avg_decode == 0);
    depth = '0;
    step(3);
  endtask

  // Random traffic on every input against the model
  task automatic test_random(int cycles);
    int    reason_cycles[          REASONS];
    int    level_cycles [THROTTLE_LEVELS+1];
    string summary;
    $display("random: %0d cycles of random inputs", cycles);
    request_mode = 2;
    foreach (reason_cycles[code]) reason_cycles[code] = 0;
    foreach (level_cycles[level]) level_cycles[level] = 0;
    for (int beat = 0; beat < cycles; beat++) begin
      reason_cycles[stall_reason]++;
      level_cycles[throttle_level]++;
      if (beat % 5000 == 0) begin
        for (int level = 0; level < THROTTLE_LEVELS; level++) begin
          throttle_rise[level]    = DEPTH_W'($urandom_range(256));
          throttle_release[level] = DEPTH_W'($urandom_range(256));
          grant_spacing[level]    = CYCLE_W'($urandom_range(0, 30));
        end
        stall_depth_rise    = DEPTH_W'($urandom_range(100, 256));
        stall_depth_release = DEPTH_W'($urandom_range(0, 256));
        stall_time          = CYCLE_W'($urandom_range(0, 300));
        rate_hyst           = CYCLE_W'($urandom_range(0, 100));
        avg_shift           = AVG_SHIFT_W'($urandom_range(7));
        distance            = DIST_W'(2 * $urandom_range(1, 5) + 1);
        round_period        = CYCLE_W'($urandom_range(5, 40));
      end
      if ($urandom_range(4) == 0) begin
        depth = DEPTH_W'($urandom_range(256));
      end
      launch      = ($urandom_range(199) == 0);
      commit      = !launch && ($urandom_range(149) == 0);
      lost_event  = ($urandom_range(2999) == 0) ? LOST_CAUSES'(1 << $urandom_range(4)) : '0;
      first_round = ($urandom_range(299) == 0);
      start       = 1'b0;
      if ($urandom_range(3999) == 0) begin
        enable = !enable;
        start  = enable;
      end
      if ($urandom_range(9999) == 0) begin
        initializing = !initializing;
      end
      step();
    end
    summary = "random: cycles by stall reason";
    foreach (reason_cycles[code]) summary = {summary, $sformatf(" %0d", reason_cycles[code])};
    $display("%s", summary);
    summary = "random: cycles by throttle level";
    foreach (level_cycles[level]) summary = {summary, $sformatf(" %0d", level_cycles[level])};
    $display("%s", summary);
    if (cycles >= 50_000) begin
      for (int code = 0; code < REASONS; code++) begin
        expect_now($sformatf("stall reason %0d seen", code), reason_cycles[code] > 0);
      end
    end
    launch      = 1'b0;
    commit      = 1'b0;
    lost_event  = '0;
    first_round = 1'b0;
    start       = 1'b0;
  endtask

  // Reset in the middle of traffic
  task automatic reset_pulse(int width);
    rst_n = 1'b0;
    step(width);
    expect_now("stall high in reset", stall && stall_reason == STALL_DISABLED);
    expect_now("no grant or patch lost in reset", !tinj_grant && !patch_lost);
    expect_now("level zero in reset", throttle_level == 0);
    rst_n        = 1'b1;
    enable       = 1'b0;
    initializing = 1'b1;
  endtask

  initial begin
    int random_cycles;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    if (!$value$plusargs("cycles=%d", random_cycles)) begin
      random_cycles = 100_000;
    end
    default_thresholds();
    $display("monitor: test %s", test_name);
    step(4);
    rst_n = 1'b1;
    step(2);

    if (test_name == "stall" || test_name == "all") begin
      test_stall();
    end else begin
      bring_up();
    end
    if (test_name == "throttle" || test_name == "all") begin
      test_throttle();
    end
    if (test_name == "grant" || test_name == "all") begin
      test_grant();
    end
    if (test_name == "rate" || test_name == "all") begin
      test_rate();
    end
    if (test_name == "random" || test_name == "all") begin
      test_random(random_cycles);
      reset_pulse(3);
      step(5);
      initializing = 1'b0;
      test_random(random_cycles / 4);
    end

    step(10);
    $display("monitor: %0d checks, %0d grants, %0d cycles", checks, grants, cycle);
    if (errors == 0 && checks > 1000 && grants > 0) begin
      $display("PASS: monitor %s", test_name);
    end else begin
      $display("FAIL: monitor %s, %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
