// Pauli frame and feed-forward

module amb_frame
  import amb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run,
    input  logic                       i_start,
    input  logic                       i_enable,
    input  logic                       i_patch_lost,
    input  logic        [  DIST_W-1:0] i_distance,
    input  logic                       i_corr_x_valid,
    input  correction_t                i_corr_x,
    input  logic                       i_corr_z_valid,
    input  correction_t                i_corr_z,
    input  logic                       i_commit,
    input  logic        [ ROUND_W-1:0] i_commit_round,
    input  logic                       i_final_valid,
    input  logic        [ ROUND_W-1:0] i_final_round,
    input  basis_e                     i_final_basis,
    input  logic                       i_final_raw,
    input  logic                       i_ff_req_valid,
    output logic                       o_ff_req_ready,
    input  logic        [ ROUND_W-1:0] i_ff_req_round,
    input  basis_e                     i_ff_req_basis,
    input  logic                       i_ff_req_raw,
    input  logic        [FF_TAG_W-1:0] i_ff_req_tag,
    output logic                       o_ff_rsp_valid,
    input  logic                       i_ff_rsp_ready,
    output logic        [FF_TAG_W-1:0] o_ff_rsp_tag,
    output logic                       o_ff_rsp_outcome,
    output ff_status_e                 o_ff_rsp_status,
    output logic                       o_final_valid,
    output basis_e                     o_final_basis,
    output logic                       o_final_outcome,
    output logic                       o_final_raw,
    output logic                       o_count_request
);

  localparam int unsigned TYPES = 2;
  localparam int unsigned HISTORY_ADDR_W = $clog2(OBS_HISTORY);
  localparam int unsigned PENDING_W = $clog2(FF_FIFO_DEPTH + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(FF_FIFO_DEPTH + 1);
  localparam logic [PENDING_W-1:0] REQUEST_LIMIT = PENDING_W'(FF_FIFO_DEPTH);
  localparam logic [ROUND_W:0] HISTORY_SPAN = (ROUND_W + 1)'(OBS_HISTORY);

  typedef struct packed {
    logic [ROUND_W-1:0]  round;
    basis_e              basis;
    logic                raw;
    logic [FF_TAG_W-1:0] tag;
  } request_t;

  // Pad the per-qubit and per-round vectors to powers of two, so an index never runs past them
  localparam int unsigned DATA_SLOTS = 1 << DATA_W;
  localparam int unsigned ROUND_SLOTS = 1 << LAYER_W;

  typedef logic [ROUND_SLOTS-1:0] round_bits_t;
  typedef logic [DATA_SLOTS-1:0] qubit_bits_t;

  // Logical support masks per distance
  function automatic qubit_bits_t row_mask(int unsigned d);
    qubit_bits_t mask;
    mask = '0;
    for (int unsigned c = 0; c < d; c++) begin
      mask[c] = 1'b1;
    end
    return mask;
  endfunction

  function automatic qubit_bits_t column_mask(int unsigned d);
    qubit_bits_t mask;
    mask = '0;
    for (int unsigned r = 0; r < d; r++) begin
      mask[r*d] = 1'b1;
    end
    return mask;
  endfunction

  qubit_bits_t                    row0_mask;
  qubit_bits_t                    column0_mask;
  qubit_bits_t [       TYPES-1:0] support;
  logic        [       TYPES-1:0] corr_valid;
  correction_t [       TYPES-1:0] corr;

  // Observable changes of the window in decode, by layer: X corrections move O_X, Z ones O_Z
  round_bits_t [       TYPES-1:0] delta_r;
  round_bits_t [       TYPES-1:0] delta_nxt;

  // History writer
  logic                           write_busy_r;
  logic                           write_busy_nxt;
  logic        [     ROUND_W-1:0] write_round_r;
  logic        [     ROUND_W-1:0] write_round_nxt;
  logic        [     LAYER_W-1:0] write_offset_r;
  logic        [     LAYER_W-1:0] write_offset_nxt;
  logic        [     LAYER_W-1:0] write_last_r;
  logic        [     LAYER_W-1:0] write_last_nxt;
  round_bits_t [       TYPES-1:0] write_delta_r;
  round_bits_t [       TYPES-1:0] write_delta_nxt;
  logic        [       TYPES-1:0] base_r;
  logic        [       TYPES-1:0] base_nxt;
  logic        [       TYPES-1:0] observable;
  logic        [       TYPES-1:0] commit_end;
  logic        [     LAYER_W-1:0] commit_last;

  // Latest committed window, which answers its own rounds while the writer fills the history
  logic        [     ROUND_W-1:0] window_first_r;
  logic        [       TYPES-1:0] window_base_r;
  logic        [     ROUND_W-1:0] window_offset;
  logic                           in_window;
  logic        [       TYPES-1:0] window_observable;
  logic        [       TYPES-1:0] answer_observable;
  logic        [       TYPES-1:0] history_r           [OBS_HISTORY];
  logic        [     ROUND_W-1:0] committed_round_r;
  logic        [     ROUND_W-1:0] committed_round_nxt;
  logic                           committed_any_r;
  logic                           committed_any_nxt;

  // Final outcome
  logic        [     ROUND_W-1:0] final_round_r;
  logic        [     ROUND_W-1:0] final_round_nxt;
  basis_e                         final_basis_r;
  basis_e                         final_basis_nxt;
  logic                           final_raw_r;
  logic                           final_raw_nxt;
  logic                           final_done_r;
  logic                           final_done_nxt;
  logic                           final_outcome_r;
  logic                           final_outcome_nxt;

  // Requests and responses
  logic                           request_ready_r;
  logic                           request_ready_nxt;
  logic                           push;
  logic                           fifo_ready;
  logic                           fifo_valid;
  logic                           fifo_pop;
  request_t                       fifo_head;
  logic        [FIFO_COUNT_W-1:0] unused_fifo_count;
  logic        [   PENDING_W-1:0] outstanding_r;
  logic        [   PENDING_W-1:0] outstanding_nxt;
  logic        [   PENDING_W-1:0] undecided_r;
  logic        [   PENDING_W-1:0] undecided_nxt;
  logic        [   PENDING_W-1:0] lost_count_r;
  logic        [   PENDING_W-1:0] lost_count_nxt;
  logic                           head_valid_r;
  logic                           head_valid_nxt;
  request_t                       head_r;
  request_t                       head_nxt;
  logic                           head_lost;
  logic                           head_invalid;
  logic                           head_committed;
  logic                           head_expired;
  logic                           head_decided;
  logic                           answer;
  logic                           rsp_taken;
  logic                           rsp_valid_r;
  logic                           rsp_valid_nxt;
  logic        [    FF_TAG_W-1:0] rsp_tag_r;
  logic        [    FF_TAG_W-1:0] rsp_tag_nxt;
  logic                           rsp_outcome_r;
  logic                           rsp_outcome_nxt;
  ff_status_e                     rsp_status_r;
  ff_status_e                     rsp_status_nxt;
  logic                           count_request_r;

  always_comb begin
    case (i_distance)
      DIST_W'(3): begin
        row0_mask    = row_mask(3);
        column0_mask = column_mask(3);
      end
      DIST_W'(5): begin
        row0_mask    = row_mask(5);
        column0_mask = column_mask(5);
      end
      DIST_W'(7): begin
        row0_mask    = row_mask(7);
        column0_mask = column_mask(7);
      end
      DIST_W'(9): begin
        row0_mask    = row_mask(9);
        column0_mask = column_mask(9);
      end
      default: begin
        row0_mask    = row_mask(MAX_DISTANCE);
        column0_mask = column_mask(MAX_DISTANCE);
      end
    endcase
  end

  assign support[TYPE_X]    = column0_mask;
  assign support[TYPE_Z]    = row0_mask;
  assign corr_valid[TYPE_X] = i_corr_x_valid;
  assign corr_valid[TYPE_Z] = i_corr_z_valid;
  assign corr[TYPE_X]       = i_corr_x;
  assign corr[TYPE_Z]       = i_corr_z;

  // Collect the window's observable changes while it decodes, and hand them to the writer at its
  // commit. A correction at layer l moves every round from l on, and the writer only reads the
  // committed layers, so the buffer region needs no filter here.
  always_comb begin
    delta_nxt = delta_r;
    for (int t = 0; t < TYPES; t++) begin
      if (corr_valid[t] && corr[t].kind == CORR_SPACE && support[t][corr[t].index]) begin
        delta_nxt[t] = delta_r[t] ^ ({ROUND_SLOTS{1'b1}} << corr[t].layer);
      end
    end
    if (i_commit || i_start || !i_run) begin
      delta_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_r <= '0;
    end else begin
      delta_r <= delta_nxt;
    end
  end

  // Commit a window at once: the committed round and the observables at its end move in the
  // commit cycle, and the writer then copies its rounds into the history one a cycle
  assign commit_last = LAYER_W'(i_commit_round) - LAYER_W'(write_round_r);

  for (genvar t = 0; t < TYPES; t++) begin : g_observable
    assign commit_end[t] = base_r[t] ^ delta_r[t][commit_last];
    assign observable[t] = window_base_r[t] ^ write_delta_r[t][write_offset_r];
  end

  always_comb begin
    write_busy_nxt      = write_busy_r;
    write_round_nxt     = write_round_r;
    write_offset_nxt    = write_offset_r;
    write_last_nxt      = write_last_r;
    write_delta_nxt     = write_delta_r;
    base_nxt            = base_r;
    committed_round_nxt = committed_round_r;
    committed_any_nxt   = committed_any_r;
    final_round_nxt     = final_round_r;
    final_basis_nxt     = final_basis_r;
    final_raw_nxt       = final_raw_r;
    final_done_nxt      = final_done_r;
    final_outcome_nxt   = final_outcome_r;

    if (write_busy_r) begin
      write_round_nxt  = write_round_r + 1'b1;
      write_offset_nxt = write_offset_r + 1'b1;
      if (write_offset_r == write_last_r) begin
        write_busy_nxt = 1'b0;
      end
    end

    // The writer is idle at a commit, so its round is the window's first
    if (i_commit) begin
      write_busy_nxt      = 1'b1;
      write_offset_nxt    = '0;
      write_last_nxt      = commit_last;
      write_delta_nxt     = delta_r;
      base_nxt            = commit_end;
      committed_round_nxt = i_commit_round;
      committed_any_nxt   = 1'b1;
    end

    // The final window's last round is the FINAL round
    if (i_final_valid) begin
      final_round_nxt   = i_final_round;
      final_basis_nxt   = i_final_basis;
      final_raw_nxt     = i_final_raw;
      final_done_nxt    = 1'b1;
      final_outcome_nxt = i_final_raw ^ commit_end[i_final_basis==BASIS_Z];
    end

    if (i_start || !i_run) begin
      write_busy_nxt      = 1'b0;
      write_round_nxt     = '0;
      base_nxt            = '0;
      committed_round_nxt = '0;
      committed_any_nxt   = 1'b0;
    end
    if (i_start) begin
      final_done_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_busy_r      <= 1'b0;
      write_round_r     <= '0;
      write_offset_r    <= '0;
      write_last_r      <= '0;
      write_delta_r     <= '0;
      base_r            <= '0;
      committed_round_r <= '0;
      committed_any_r   <= 1'b0;
      final_round_r     <= '0;
      final_basis_r     <= BASIS_Z;
      final_raw_r       <= 1'b0;
      final_done_r      <= 1'b0;
      final_outcome_r   <= 1'b0;
    end else begin
      write_busy_r      <= write_busy_nxt;
      write_round_r     <= write_round_nxt;
      write_offset_r    <= write_offset_nxt;
      write_last_r      <= write_last_nxt;
      write_delta_r     <= write_delta_nxt;
      base_r            <= base_nxt;
      committed_round_r <= committed_round_nxt;
      committed_any_r   <= committed_any_nxt;
      final_round_r     <= final_round_nxt;
      final_basis_r     <= final_basis_nxt;
      final_raw_r       <= final_raw_nxt;
      final_done_r      <= final_done_nxt;
      final_outcome_r   <= final_outcome_nxt;
    end
  end

  // Keep the window's first round and starting observables until the next commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_first_r <= '0;
      window_base_r  <= '0;
    end else if (i_commit) begin
      window_first_r <= write_round_r;
      window_base_r  <= base_r;
    end
  end

  // The history needs no reset, because only rounds written in this experiment are read
  always_ff @(posedge i_clk) begin
    if (write_busy_r) begin
      history_r[write_round_r[HISTORY_ADDR_W-1:0]] <= observable;
    end
  end

  // Take requests into the FIFO while fewer than its depth are unanswered
  assign push = i_ff_req_valid && request_ready_r;

  amb_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(FF_FIFO_DEPTH)
  ) u_requests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data ({i_ff_req_round, i_ff_req_basis, i_ff_req_raw, i_ff_req_tag}),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_head),
      .o_count(unused_fifo_count)
  );

  // Decide the oldest request
  assign head_lost      = (lost_count_r != '0) || !i_enable || i_patch_lost;
  assign head_invalid   = final_done_r && (head_r.round >= final_round_r);
  assign head_committed = committed_any_r && (head_r.round <= committed_round_r);
  assign head_expired   = ({1'b0, head_r.round} + HISTORY_SPAN) <= {1'b0, committed_round_r};
  assign head_decided   = head_lost || head_invalid || head_committed;
  assign rsp_taken      = rsp_valid_r && i_ff_rsp_ready;
  assign answer         = head_valid_r && head_decided && (!rsp_valid_r || i_ff_rsp_ready);
  assign fifo_pop       = fifo_valid && (!head_valid_r || answer);

  // Answer a round of the latest window from its own observables, and older rounds from the history
  assign window_offset  = head_r.round - window_first_r;
  assign in_window      = (window_offset <= ROUND_W'(write_last_r));

  for (genvar t = 0; t < TYPES; t++) begin : g_answer
    assign window_observable[t] = window_base_r[t] ^ write_delta_r[t][window_offset[LAYER_W-1:0]];
  end

  assign answer_observable = in_window ? window_observable
      : history_r[head_r.round[HISTORY_ADDR_W-1:0]];

  always_comb begin
    head_valid_nxt  = head_valid_r;
    head_nxt        = head_r;
    rsp_valid_nxt   = rsp_valid_r && !i_ff_rsp_ready;
    rsp_tag_nxt     = rsp_tag_r;
    rsp_outcome_nxt = rsp_outcome_r;
    rsp_status_nxt  = rsp_status_r;

    if (answer) begin
      head_valid_nxt  = 1'b0;
      rsp_valid_nxt   = 1'b1;
      rsp_tag_nxt     = head_r.tag;
      rsp_outcome_nxt = 1'b0;
      if (head_lost) begin
        rsp_status_nxt = FF_LOST;
      end else if (head_invalid) begin
        rsp_status_nxt = FF_INVALID;
      end else if (head_expired) begin
        rsp_status_nxt = FF_EXPIRED;
      end else begin
        rsp_status_nxt  = FF_OK;
        rsp_outcome_nxt = head_r.raw ^ answer_observable[head_r.basis==BASIS_Z];
      end
    end
    if (fifo_pop) begin
      head_valid_nxt = 1'b1;
      head_nxt       = fifo_head;
    end
  end

  // Count unanswered requests, and those that must be answered LOST after a disable
  always_comb begin
    outstanding_nxt = outstanding_r + PENDING_W'(push) - PENDING_W'(rsp_taken);
    undecided_nxt   = undecided_r + PENDING_W'(push) - PENDING_W'(answer);
    lost_count_nxt  = lost_count_r;
    if (!i_enable) begin
      lost_count_nxt = undecided_nxt;
    end else if (answer && lost_count_r != '0) begin
      lost_count_nxt = lost_count_r - 1'b1;
    end
    request_ready_nxt = (outstanding_nxt < REQUEST_LIMIT);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_ready_r <= 1'b0;
      outstanding_r   <= '0;
      undecided_r     <= '0;
      lost_count_r    <= '0;
      head_valid_r    <= 1'b0;
      head_r          <= '0;
      rsp_valid_r     <= 1'b0;
      rsp_tag_r       <= '0;
      rsp_outcome_r   <= 1'b0;
      rsp_status_r    <= FF_OK;
      count_request_r <= 1'b0;
    end else begin
      request_ready_r <= request_ready_nxt;
      outstanding_r   <= outstanding_nxt;
      undecided_r     <= undecided_nxt;
      lost_count_r    <= lost_count_nxt;
      head_valid_r    <= head_valid_nxt;
      head_r          <= head_nxt;
      rsp_valid_r     <= rsp_valid_nxt;
      rsp_tag_r       <= rsp_tag_nxt;
      rsp_outcome_r   <= rsp_outcome_nxt;
      rsp_status_r    <= rsp_status_nxt;
      count_request_r <= push;
    end
  end

  // Outputs
  assign o_ff_req_ready   = request_ready_r;
  assign o_ff_rsp_valid   = rsp_valid_r;
  assign o_ff_rsp_tag     = rsp_tag_r;
  assign o_ff_rsp_outcome = rsp_outcome_r;
  assign o_ff_rsp_status  = rsp_status_r;
  assign o_final_valid    = final_done_r;
  assign o_final_basis    = final_basis_r;
  assign o_final_outcome  = final_outcome_r;
  assign o_final_raw      = final_raw_r;
  assign o_count_request  = count_request_r;

  // Assertions
`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_ready)
  else $error("feed-forward FIFO full while ready");

  a_outstanding_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= REQUEST_LIMIT)
  else $error("more than %0d requests unanswered", FF_FIFO_DEPTH);

  a_lost_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_count_r <= undecided_r)
  else $error("more LOST answers owed than requests pending");

  a_request_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ff_req_valid && !o_ff_req_ready |=> i_ff_req_valid && $stable(
      {i_ff_req_round, i_ff_req_basis, i_ff_req_raw, i_ff_req_tag}
  ))
  else $error("feed-forward request dropped or changed while refused");

  a_response_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ff_rsp_valid && !i_ff_rsp_ready |=> o_ff_rsp_valid && $stable(
      {o_ff_rsp_tag, o_ff_rsp_outcome, o_ff_rsp_status}
  ))
  else $error("feed-forward response changed while stalled");

  a_commit_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |-> !i_corr_x_valid && !i_corr_z_valid && !write_busy_r)
  else $error("window committed with a correction or a history write under way");

  a_commit_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && i_run |-> i_commit_round - write_round_r < MAX_LAYERS)
  else $error("commit of rounds %0d to %0d", write_round_r, i_commit_round);

  a_corr_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_corr_x_valid && i_corr_x.layer >= LAYER_W'(MAX_LAYERS))
        && !(i_corr_z_valid && i_corr_z.layer >= LAYER_W'(MAX_LAYERS)))
  else $error("correction beyond the window's layers");

  a_final_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_final_valid |-> i_commit && i_final_round == i_commit_round)
  else $error("FINAL record apart from the final window's commit");
`endif

endmodule
