// Logical sequencer model

module tb_sequencer
  import tb_pkg::*;
#(
    parameter string NAME = "sequencer"
) (
    input  logic          clk,
    input  longint        cycle,
    input  int            frames_sent,
    output logic          tinj_req,
    input  logic          tinj_grant,
    input  logic   [ 2:0] throttle_level,
    input  logic          stall,
    input  logic   [ 2:0] stall_reason,
    output logic          ff_req_valid,
    input  logic          ff_req_ready,
    output logic   [31:0] ff_req_round,
    output logic          ff_req_basis,
    output logic          ff_req_raw,
    output logic   [ 7:0] ff_req_tag,
    input  logic          ff_rsp_valid,
    output logic          ff_rsp_ready,
    input  logic   [ 7:0] ff_rsp_tag,
    input  logic          ff_rsp_outcome,
    input  logic   [ 1:0] ff_rsp_status
);

  // Requests and expected responses
  int             request_count = 0;
  int             after_frame             [$];
  int             request_round           [$];
  logic           request_basis           [$];
  logic           request_raw             [$];
  logic    [ 7:0] request_tag             [$];
  logic    [ 7:0] expect_tag              [$];
  logic           expect_outcome          [$];
  logic    [ 1:0] expect_status           [$];

  // Results
  longint         request_accept          [$];
  longint         response_first_valid    [$];
  longint         response_cycle          [$];
  logic    [ 1:0] response_status         [$];
  int             responses = 0;
  int             issued = 0;
  longint         grants = 0;
  longint         stall_with_request = 0;
  longint         stall_cycles = 0;

  // Settings
  logic           running = 1'b0;
  logic           checking = 1'b0;
  logic           tinj_enable = 1'b0;
  logic           withdraw = 1'b0;
  logic           final_gate = 1'b0;
  logic           enabled = 1'b0;
  logic           lost_allowed = 1'b0;
  logic           check_outcome = 1'b1;
  int             dump_fd = 0;
  int             tinj_idle_max = 40;
  int             ready_stall_percent = 0;
  int             spacing                 [5] = '{0, 80, 160, 320, 640};

  // T-injection state
  int             tinj_wait = 0;
  longint         last_grant = -1000000;
  logic    [ 2:0] level_before = 3'd0;
  logic           request_before = 1'b0;

  // Single request outside an experiment
  logic           lone_active = 1'b0;
  logic           lone_valid = 1'b0;
  logic    [31:0] lone_round = '0;
  logic    [ 7:0] lone_tag = '0;

  // Response state
  logic           rsp_pending = 1'b0;
  logic    [10:0] rsp_held = '0;
  longint         rsp_valid_since = -1;
  realtime        abort_time = -1.0;
  longint         abort_cycle = -1;

  initial begin
    tinj_req     = 1'b0;
    ff_req_valid = 1'b0;
    ff_req_round = '0;
    ff_req_basis = 1'b0;
    ff_req_raw   = 1'b0;
    ff_req_tag   = '0;
    ff_rsp_ready = 1'b0;
  end

  // Requests: after frame, round, basis, raw, tag
  task automatic load_requests(string path);
    int fd;
    int code;
    int frame;
    int round;
    int basis;
    int raw;
    int tag;
    running = 1'b0;
    after_frame.delete();
    request_round.delete();
    request_basis.delete();
    request_raw.delete();
    request_tag.delete();
    request_count = 0;
    fd            = $fopen(path, "r");
    if (fd == 0) begin
      error(NAME, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%d %d %d %d %d", frame, round, basis, raw, tag);
      if (code != 5) break;
      after_frame.push_back(frame);
      request_round.push_back(round);
      request_basis.push_back(basis[0]);
      request_raw.push_back(raw[0]);
      request_tag.push_back(tag[7:0]);
      request_count++;
    end
    $fclose(fd);
  endtask

  // Responses: tag, outcome, status
  task automatic load_responses(string path);
    int fd;
    int code;
    int tag;
    int outcome;
    int status;
    expect_tag.delete();
    expect_outcome.delete();
    expect_status.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error(NAME, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%d %d %d", tag, outcome, status);
      if (code != 3) break;
      expect_tag.push_back(tag[7:0]);
      expect_outcome.push_back(outcome[0]);
      expect_status.push_back(status[1:0]);
    end
    $fclose(fd);
  endtask

  task automatic start(logic tinj, int idle_max, int ready_stall, int spacing_1, int spacing_2,
                       int spacing_3, int spacing_4);
    tinj_enable         = tinj;
    tinj_idle_max       = idle_max;
    ready_stall_percent = ready_stall;
    spacing             = '{0, spacing_1, spacing_2, spacing_3, spacing_4};
    request_accept.delete();
    response_first_valid.delete();
    response_cycle.delete();
    response_status.delete();
    responses          = 0;
    issued             = 0;
    grants             = 0;
    stall_with_request = 0;
    stall_cycles       = 0;
    tinj_wait          = $urandom_range(tinj_idle_max);
    last_grant         = -1000000;
    withdraw           = 1'b0;
    final_gate         = 1'b0;
    enabled            = 1'b0;
    lost_allowed       = 1'b0;
    running            = 1'b1;
    checking           = 1'b1;
  endtask

  // Requests wait for the enable, and one after frame -1 for the final commit
  function automatic logic request_due(int index);
    if (!enabled) return 1'b0;
    return (after_frame[index] < 0) ? final_gate : frames_sent >= after_frame[index];
  endfunction

  // Stop raising T-injection requests; a raised one is held until granted
  task automatic stop_injection();
    tinj_enable = 1'b0;
  endtask

  // Take back a request that can no longer be granted, at the end of an experiment
  task automatic withdraw_injection();
    withdraw = 1'b1;
    @(posedge clk);
    @(posedge clk);
    withdraw = 1'b0;
  endtask

  // Forget every request, as the sequencer must after a core reset
  task automatic abort();
    running     = 1'b0;
    tinj_enable = 1'b0;
    withdraw    = 1'b1;
    issued      = request_count;
    expect_tag.delete();
    expect_outcome.delete();
    expect_status.delete();
    rsp_pending = 1'b0;
    abort_time  = $realtime;
    abort_cycle = cycle;
  endtask

  // Send one request and wait for its response, with no experiment running
  task automatic lone_request(input logic [31:0] round, input logic [7:0] tag,
                              output logic [7:0] response_tag, output logic response_outcome,
                              output logic [1:0] response_status, output logic answered);
    lone_round  = round;
    lone_tag    = tag;
    lone_active = 1'b1;
    lone_valid  = 1'b1;
    answered    = 1'b0;
    for (int k = 0; k < 4000 && !answered; k++) begin
      @(posedge clk);
      if (ff_rsp_valid === 1'b1 && ff_rsp_ready) begin
        response_tag     = ff_rsp_tag;
        response_outcome = ff_rsp_outcome;
        response_status  = ff_rsp_status;
        answered         = 1'b1;
      end
    end
    lone_valid  = 1'b0;
    lone_active = 1'b0;
  endtask

  function automatic logic all_answered();
    return issued >= request_count && responses >= expect_tag.size();
  endfunction

  function automatic int outstanding();
    return request_accept.size() - responses;
  endfunction

  // T-injection requests held until granted
  always @(posedge clk) begin
    if (checking && tinj_grant === 1'b1) begin
      int     level;
      longint gap;
      if (!request_before) begin
        error(NAME, $sformatf("cycle %0d: grant without a request", cycle));
      end
      if (stall !== 1'b0) begin
        error(NAME, $sformatf(
              "cycle %0d: grant while stall is high (reason %0d)", cycle, stall_reason));
      end

      // Check the spacing of the lower of the levels around the grant
      level = (throttle_level < level_before) ? throttle_level : level_before;
      if (level > 4) level = 4;
      gap = cycle - last_grant;
      if (gap < 2) begin
        error(NAME, $sformatf("cycle %0d: grant in the cycle after a grant", cycle));
      end else if (gap < spacing[level]) begin
        error(NAME, $sformatf(
              "cycle %0d: grant %0d cycles after the previous one at level %0d", cycle, gap, level
              ));
      end
      last_grant = cycle;
      grants++;
    end
    level_before   <= throttle_level;
    request_before <= tinj_req;

    if (stall === 1'b1) stall_cycles++;

    if (tinj_grant === 1'b1 || withdraw) begin
      tinj_req <= 1'b0;
      tinj_wait = $urandom_range(tinj_idle_max);
    end else if (tinj_enable && !tinj_req) begin
      if (tinj_wait > 0) begin
        tinj_wait--;
      end else begin
        tinj_req <= 1'b1;
      end
    end
  end

  // Feed-forward requests, each after its frame has been sent
  always @(posedge clk) begin
    logic taken;
    taken = ff_req_valid && ff_req_ready;
    if (taken && !lone_valid) begin
      request_accept.push_back(cycle);
      issued++;
    end
    if (lone_valid && taken) begin
      lone_valid = 1'b0;
      ff_req_valid <= 1'b0;
    end else if (ff_req_valid && !taken && (running || lone_valid)) begin
      ff_req_valid <= 1'b1;
    end else if (lone_valid) begin
      ff_req_valid <= 1'b1;
      ff_req_round <= lone_round;
      ff_req_basis <= 1'b0;
      ff_req_raw   <= 1'b1;
      ff_req_tag   <= lone_tag;
    end else if (running && issued < request_count && request_due(issued)) begin
      ff_req_valid <= 1'b1;
      ff_req_round <= request_round[issued];
      ff_req_basis <= request_basis[issued];
      ff_req_raw   <= request_raw[issued];
      ff_req_tag   <= request_tag[issued];
    end else begin
      ff_req_valid <= 1'b0;
    end
    if (stall === 1'b1 && (outstanding() > 0 || ff_req_valid)) begin
      stall_with_request++;
    end
  end

  // Feed-forward responses in request order
  always @(posedge clk) begin
    if (lone_active) begin
      rsp_pending     = 1'b0;
      rsp_valid_since = -1;
    end else if (checking && ff_rsp_valid === 1'b1) begin
      if (rsp_valid_since < 0) rsp_valid_since = cycle;

      // Check that a held response does not change
      if (rsp_pending && rsp_held != {ff_rsp_tag, ff_rsp_outcome, ff_rsp_status}) begin
        error(NAME, $sformatf("cycle %0d: response changed while waiting for ready", cycle));
      end
      rsp_pending = 1'b1;
      rsp_held    = {ff_rsp_tag, ff_rsp_outcome, ff_rsp_status};

      if (ff_rsp_ready) begin
        if (responses >= expect_tag.size() && $realtime == abort_time) begin
          // The abort at the reset's first edge may run ahead of this check in the same time
          // step. A response taken at that edge answers a request that the reset discards.
        end else if (responses >= expect_tag.size()) begin
          error(NAME, $sformatf(
                "cycle %0d: response tag %0d beyond the %0d expected",
                cycle,
                ff_rsp_tag,
                expect_tag.size()
                ));
        end else if (lost_allowed && ff_rsp_tag === expect_tag[responses]
                     && ff_rsp_status === FF_LOST && ff_rsp_outcome === 1'b0) begin
          // A disable that races the commit may answer any request LOST
        end else if (ff_rsp_tag !== expect_tag[responses] || ff_rsp_status !== expect_status[responses]
                     || (check_outcome && ff_rsp_outcome !== expect_outcome[responses])) begin
          error(NAME, $sformatf(
                "cycle %0d: response %0d is tag %0d outcome %0d status %0d, expected tag %0d outcome %0d status %0d",
                cycle,
                responses,
                ff_rsp_tag,
                ff_rsp_outcome,
                ff_rsp_status,
                expect_tag[responses],
                expect_outcome[responses],
                expect_status[responses]
                ));
        end
        if (responses >= request_accept.size()) begin
          error(NAME, $sformatf("cycle %0d: response without an accepted request", cycle));
        end
        if (dump_fd != 0) begin
          $fdisplay(dump_fd, "F %0d %0d %0d %0d", ff_rsp_tag, ff_rsp_outcome, ff_rsp_status, cycle);
        end
        response_first_valid.push_back(rsp_valid_since);
        response_cycle.push_back(cycle);
        response_status.push_back(ff_rsp_status);
        responses++;
        rsp_pending     = 1'b0;
        rsp_valid_since = -1;
      end
    end else begin
      // A response still valid at the reset's first edge is discarded by the reset, which may run
      // ahead of this check in the same time step
      if (checking && rsp_pending && !(abort_cycle >= 0 && cycle <= abort_cycle + 2)) begin
        error(NAME, $sformatf("cycle %0d: response valid dropped before ready", cycle));
      end
      rsp_pending     = 1'b0;
      rsp_valid_since = -1;
    end
    ff_rsp_ready <= lone_active || (running && ($urandom_range(99) >= ready_stall_percent));
  end

  // Grant and stall rule
  property no_grant_in_stall;
    @(posedge clk) disable iff (!checking) !(tinj_grant && stall);
  endproperty
  assert property (no_grant_in_stall)
  else error(NAME, "assertion: grant in a cycle with stall high");

endmodule
