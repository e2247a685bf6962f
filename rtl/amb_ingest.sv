// Syndrome ingest

module amb_ingest
  import amb_pkg::*;
#(
    localparam int unsigned ROUND_TIMEOUT_W = CYCLE_W,
    localparam int unsigned START_TIMEOUT_W = 32,
    localparam int unsigned LINK_LIMIT_W    = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_s_tvalid,
    output logic                             o_s_tready,
    input  logic       [         WORD_W-1:0] i_s_tdata,
    input  logic                             i_s_tlast,
    input  logic                             i_run,
    input  logic                             i_start,
    input  logic                             i_enable,
    input  logic                             i_patch_lost,
    input  logic                             i_initializing,
    input  logic       [         DIST_W-1:0] i_distance,
    input  logic       [ROUND_TIMEOUT_W-1:0] i_round_timeout,
    input  logic       [START_TIMEOUT_W-1:0] i_start_timeout,
    input  logic       [   LINK_LIMIT_W-1:0] i_link_limit,
    output logic                             o_rec_valid,
    input  logic                             i_rec_ready,
    output round_rec_t                       o_rec,
    output logic                             o_first_round,
    output logic                             o_lost_link,
    output logic                             o_lost_start,
    output logic                             o_count_ok,
    output logic                             o_count_crc,
    output logic                             o_count_length,
    output logic                             o_count_header,
    output logic                             o_count_duplicate,
    output logic                             o_count_late,
    output logic                             o_count_timeout,
    output logic                             o_count_gap
);

  localparam int unsigned RUN_W = LINK_LIMIT_W + 1;
  localparam int unsigned TIMER_W = ROUND_TIMEOUT_W + 1;
  localparam int unsigned HISTORY = QUEUE_ROUNDS;
  localparam int unsigned HISTORY_W = QUEUE_ADDR_W;
  localparam logic [ROUND_W-1:0] HISTORY_SPAN = HISTORY;
  localparam int unsigned EXPECTED_LOW_W = 4;
  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned CHUNKS = ROUND_W / CHUNK_W;
  localparam int unsigned EXPECTED_HIGH_W = ROUND_W - EXPECTED_LOW_W;

  // Order of the frame's round against an expected round
  typedef struct packed {
    logic               equal;
    logic               ahead;
    logic               recent;
    logic [ROUND_W-1:0] ahead_by;
  } order_t;

  // Subtract byte by byte, each byte's difference chosen by the borrow from the bytes below
  function automatic order_t order_of(logic [ROUND_W-1:0] round, logic [ROUND_W-1:0] expected);
    order_t             result;
    logic   [CHUNK_W:0] plain;
    logic   [CHUNK_W:0] borrowed;
    logic               borrow;
    borrow = 1'b0;
    for (int k = 0; k < CHUNKS; k++) begin
      plain = {1'b0, round[k*CHUNK_W+:CHUNK_W]} - {1'b0, expected[k*CHUNK_W+:CHUNK_W]};
      borrowed = {1'b0, round[k*CHUNK_W+:CHUNK_W]} + {1'b1, ~expected[k*CHUNK_W+:CHUNK_W]};
      result.ahead_by[k*CHUNK_W+:CHUNK_W] = borrow ? borrowed[CHUNK_W-1:0] : plain[CHUNK_W-1:0];
      borrow = borrow ? borrowed[CHUNK_W] : plain[CHUNK_W];
    end
    result.equal  = (round == expected);
    result.ahead  = !borrow && !result.equal;
    result.recent = result.equal || (&result.ahead_by[ROUND_W-1:HISTORY_W]);
    return result;
  endfunction

  // Frame from the parser
  logic                             frame_end;
  logic                             frame_good;
  logic                             length_bad;
  logic                             crc_bad;
  logic                             header_bad;
  logic       [        ROUND_W-1:0] round_r;
  logic                             frame_final;
  basis_e                           frame_basis;

  // Sequencing
  logic                             active;
  logic                             halted_r;
  logic                             halted_nxt;
  logic                             pend_valid_r;
  logic                             pend_valid_nxt;
  logic                             pend_behind_r;
  logic                             pend_behind_nxt;
  logic       [        ROUND_W-1:0] expected_r;
  logic       [        ROUND_W-1:0] expected_nxt;
  logic       [        ROUND_W-1:0] expected_step;
  logic       [EXPECTED_HIGH_W-1:0] expected_high_plus_r;
  logic                             started_r;
  logic                             started_nxt;
  logic                             final_done_r;
  logic                             final_done_nxt;
  logic       [        HISTORY-1:0] erased_map_r;
  logic       [        HISTORY-1:0] erased_map_nxt;
  logic       [          RUN_W-1:0] erased_run_r;
  logic       [          RUN_W-1:0] erased_run_nxt;
  logic       [        TIMER_W-1:0] round_timer_r;
  logic       [        TIMER_W-1:0] round_timer_nxt;
  logic       [        TIMER_W-1:0] frame_age_r;
  logic       [        TIMER_W-1:0] frame_age_nxt;
  logic                             timeout_due_r;
  logic                             timeout_due_nxt;
  logic       [        TIMER_W-1:0] timer_step;
  logic       [        TIMER_W-1:0] age_step;
  logic                             due_hold;
  logic                             due_frame;
  logic                             due_timeout;
  logic                             timer_running;
  logic       [START_TIMEOUT_W-1:0] start_timer_r;
  logic       [START_TIMEOUT_W-1:0] start_timer_nxt;

  // Classification of the pending frame
  logic                             round_equal;
  logic                             round_ahead;
  logic                             gap_fits;
  logic                             round_recent;
  logic                             round_filled;
  order_t                           order_same_r;
  order_t                           order_step_r;
  order_t                           order;
  logic                             stepped_r;

  // Record output
  logic                             slot_free;
  logic                             emit;
  logic                             emit_erased;
  logic                             emit_final;
  logic                             emit_timeout;
  logic                             rec_valid_r;
  logic                             rec_valid_nxt;
  round_rec_t                       rec_r;
  round_rec_t                       rec_nxt;
  round_rec_t                       rec_frame;
  logic                             rec_first_r;
  logic                             rec_first_nxt;
  logic       [        MAX_ANC-1:0] synd_x;
  logic       [        MAX_ANC-1:0] synd_z;
  logic       [       MAX_DATA-1:0] data_bits;
  logic       [     MAX_QUBITS-1:0] leak_bits;
  logic       [     MAX_QUBITS-1:0] erase_bits;
  logic                             tready_r;
  logic                             tready_nxt;
  logic                             take_frame;

  // Event pulses
  logic                             count_ok;
  logic                             count_crc;
  logic                             count_length;
  logic                             count_header;
  logic                             count_duplicate;
  logic                             count_late;
  logic                             count_timeout;
  logic                             count_gap;
  logic                             lost_link;
  logic                             lost_start;
  logic                             first_round;
  logic                             count_ok_r;
  logic                             count_crc_r;
  logic                             count_length_r;
  logic                             count_header_r;
  logic                             count_duplicate_r;
  logic                             count_late_r;
  logic                             count_timeout_r;
  logic                             count_gap_r;
  logic                             lost_link_r;
  logic                             lost_start_r;
  logic                             first_round_r;

  assign active = i_run && !halted_r;

  // Parse and check the frames
  amb_ingest_frame u_frame (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_s_tvalid  (i_s_tvalid),
      .i_s_tready  (tready_r),
      .i_s_tdata   (i_s_tdata),
      .i_s_tlast   (i_s_tlast),
      .i_distance  (i_distance),
      .o_frame_end (frame_end),
      .o_frame_good(frame_good),
      .o_length_bad(length_bad),
      .o_crc_bad   (crc_bad),
      .o_header_bad(header_bad),
      .o_round     (round_r),
      .o_final     (frame_final),
      .o_basis     (frame_basis),
      .o_synd_x    (synd_x),
      .o_synd_z    (synd_z),
      .o_data_bits (data_bits),
      .o_leak      (leak_bits),
      .o_erase     (erase_bits)
  );

  // Assemble the record of the pending frame
  always_comb begin
    rec_frame       = '0;
    rec_frame.round = expected_r;
    if (frame_final) begin
      rec_frame.status    = ROUND_FINAL;
      rec_frame.basis     = frame_basis;
      rec_frame.data_bits = data_bits;
    end else begin
      rec_frame.status = ROUND_NORMAL;
      rec_frame.basis  = BASIS_Z;
      rec_frame.synd_x = synd_x;
      rec_frame.synd_z = synd_z;
      rec_frame.leak   = leak_bits;
      rec_frame.erase  = erase_bits;
    end
  end

  // Step the expected round without a carry chain.
  // The high part takes a registered increment, which is current because the low part needs
  // 2^EXPECTED_LOW_W steps to carry again, also after a clear.
  assign expected_step = {
    (&expected_r[EXPECTED_LOW_W-1:0]) ? expected_high_plus_r : expected_r[ROUND_W-1:EXPECTED_LOW_W],
    expected_r[EXPECTED_LOW_W-1:0] + 1'b1
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_high_plus_r <= EXPECTED_HIGH_W'(1);
    end else begin
      expected_high_plus_r <= expected_r[ROUND_W-1:EXPECTED_LOW_W] + 1'b1;
    end
  end

  // Order the frame's round against both possible expected rounds of the next cycle.
  // The round word is captured at least four cycles before the CRC word, so the order is current
  // whenever a frame is pending. A frame is never pending in the cycle after a clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_same_r <= '0;
      order_step_r <= '0;
      stepped_r    <= 1'b0;
    end else begin
      order_same_r <= order_of(round_r, expected_r);
      order_step_r <= order_of(round_r, expected_step);
      stepped_r    <= emit;
    end
  end

  assign order        = stepped_r ? order_step_r : order_same_r;
  assign round_equal  = order.equal;
  assign round_ahead  = order.ahead;
  assign round_recent = order.recent;
  assign gap_fits     = (order.ahead_by <= ROUND_W'(i_link_limit));
  assign round_filled = erased_map_r[round_r[HISTORY_W-1:0]];

  assign slot_free    = !rec_valid_r || i_rec_ready;

  // Sequence rounds, one record a cycle at most
  always_comb begin
    halted_nxt      = halted_r;
    pend_valid_nxt  = pend_valid_r;
    pend_behind_nxt = pend_behind_r;
    expected_nxt    = expected_r;
    started_nxt     = started_r;
    final_done_nxt  = final_done_r;
    erased_run_nxt  = erased_run_r;
    start_timer_nxt = start_timer_r;
    emit            = 1'b0;
    emit_erased     = 1'b0;
    emit_final      = 1'b0;
    emit_timeout    = 1'b0;
    count_ok        = 1'b0;
    count_duplicate = 1'b0;
    count_late      = 1'b0;
    count_timeout   = 1'b0;
    count_gap       = 1'b0;
    lost_link       = 1'b0;
    lost_start      = 1'b0;

    // Queue a good frame for sequencing, behind a timeout that is already due
    if (frame_good && active && !final_done_r) begin
      pend_valid_nxt  = 1'b1;
      pend_behind_nxt = timeout_due_r;
    end

    // Drop every frame that ends after the FINAL record
    if (frame_end && final_done_r) begin
      count_late = 1'b1;
    end

    // Take a pending frame ahead of a timeout that expired after the frame ended.
    // The stream is held while a timeout is due, but the word taken in the cycle before can still
    // end a frame, and that frame waits for the timeout.
    take_frame = pend_valid_r && !(pend_behind_r && timeout_due_r);
    if (timeout_due_r && slot_free && !take_frame) begin
      emit            = 1'b1;
      emit_erased     = 1'b1;
      emit_timeout    = 1'b1;
      count_timeout   = 1'b1;
      pend_behind_nxt = 1'b0;
    end else if (take_frame) begin
      if (round_equal) begin
        if (slot_free) begin
          pend_valid_nxt = 1'b0;
          emit           = 1'b1;
          emit_final     = frame_final;
          count_ok       = 1'b1;
        end
      end else if (round_ahead) begin
        if (!gap_fits) begin
          pend_valid_nxt = 1'b0;
          lost_link      = 1'b1;
        end else if (slot_free) begin
          emit        = 1'b1;
          emit_erased = 1'b1;
          count_gap   = 1'b1;
        end
      end else if (!round_recent) begin
        pend_valid_nxt = 1'b0;
        count_late     = 1'b1;
      end else if (round_filled) begin
        if (!frame_final) begin
          pend_valid_nxt = 1'b0;
          count_late     = 1'b1;
        end else if (slot_free) begin
          pend_valid_nxt = 1'b0;
          emit           = 1'b1;
          emit_final     = 1'b1;
          count_ok       = 1'b1;
          count_late     = 1'b1;
        end
      end else begin
        pend_valid_nxt  = 1'b0;
        count_duplicate = 1'b1;
      end
    end

    // Advance the expected round
    if (emit) begin
      expected_nxt = expected_step;
      started_nxt  = 1'b1;
      if (emit_final) begin
        final_done_nxt = 1'b1;
      end
      if (emit_erased) begin
        erased_run_nxt = erased_run_r + 1'b1;
        if (erased_run_r >= RUN_W'(i_link_limit)) begin
          lost_link = 1'b1;
        end
      end else if (!emit_final) begin
        erased_run_nxt = '0;
      end
    end

    // Give up when round 0 never comes.
    // The timer also steps in the cycle of round 0 and of a loss, because it is only read before
    // round 0 and is cleared when the experiment ends.
    if (!started_r) begin
      lost_start      = !emit && (start_timer_r >= i_start_timeout);
      start_timer_nxt = start_timer_r + 1'b1;
    end

    if (lost_link || lost_start) begin
      halted_nxt     = 1'b1;
      pend_valid_nxt = 1'b0;
    end

    // Clear the experiment while not running
    if (!active || i_start) begin
      pend_valid_nxt = 1'b0;
      expected_nxt   = '0;
      started_nxt    = 1'b0;
      final_done_nxt = 1'b0;
      erased_run_nxt = '0;
    end
    if (!active) begin
      start_timer_nxt = '0;
    end
    if (!i_run) begin
      halted_nxt = 1'b0;
    end
    if (!pend_valid_nxt) begin
      pend_behind_nxt = 1'b0;
    end
  end

  // Mark each emitted round as erased or received
  always_comb begin
    erased_map_nxt = erased_map_r;
    if (emit) begin
      erased_map_nxt[expected_r[HISTORY_W-1:0]] = emit_erased;
    end
  end

  // Time the rounds from the last word of the last frame taken, or from the nominal time of the
  // last timeout, so that a late insertion does not push the next one back
  always_comb begin
    frame_age_nxt = frame_age_r + 1'b1;
    if (frame_end) begin
      frame_age_nxt = TIMER_W'(1);
    end
    round_timer_nxt = timer_step;
    if (emit_timeout) begin
      round_timer_nxt = timer_step - TIMER_W'(i_round_timeout);
    end else if (emit) begin
      round_timer_nxt = age_step;
    end
    if (!timer_running) begin
      round_timer_nxt = '0;
    end
  end

  // Decide the next timeout for each way the timer can move, then pick one.
  // After a timeout the timer holds step - T modulo 2^TIMER_W, which reaches T again when the step
  // is below T (it wrapped) or at least 2T.
  assign timer_step = round_timer_r + 1'b1;
  assign age_step = frame_age_r + 1'b1;
  assign due_hold = (timer_step >= TIMER_W'(i_round_timeout));
  assign due_frame = (age_step >= TIMER_W'(i_round_timeout));
  assign due_timeout   = (timer_step < TIMER_W'(i_round_timeout))
      || ({1'b0, timer_step} >= {1'b0, i_round_timeout, 1'b0});
  assign timer_running = active && !i_start && started_nxt && !final_done_nxt && !lost_link
      && !lost_start;

  always_comb begin
    timeout_due_nxt = due_hold;
    if (emit_timeout) begin
      timeout_due_nxt = due_timeout;
    end else if (emit) begin
      timeout_due_nxt = due_frame;
    end
    timeout_due_nxt = timeout_due_nxt && timer_running;
  end

  // Load the output record
  always_comb begin
    rec_valid_nxt = rec_valid_r;
    rec_nxt       = rec_r;
    rec_first_nxt = rec_first_r;
    if (rec_valid_r && i_rec_ready) begin
      rec_valid_nxt = 1'b0;
    end
    if (emit && !lost_link) begin
      rec_valid_nxt = 1'b1;
      rec_first_nxt = !started_r;
      if (emit_erased) begin
        rec_nxt        = '0;
        rec_nxt.round  = expected_r;
        rec_nxt.status = ROUND_ERASED;
      end else begin
        rec_nxt = rec_frame;
      end
    end
    if (!i_run) begin
      rec_valid_nxt = 1'b0;
    end
  end

  assign first_round = rec_valid_r && i_rec_ready && rec_first_r && i_run;

  // Hold the stream while a frame waits or a timeout is due
  assign tready_nxt  = !i_initializing && !pend_valid_nxt && !timeout_due_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halted_r      <= 1'b0;
      pend_valid_r  <= 1'b0;
      pend_behind_r <= 1'b0;
      expected_r    <= '0;
      started_r     <= 1'b0;
      final_done_r  <= 1'b0;
      erased_map_r  <= '0;
      erased_run_r  <= '0;
      round_timer_r <= '0;
      frame_age_r   <= '0;
      timeout_due_r <= 1'b0;
      start_timer_r <= '0;
      rec_valid_r   <= 1'b0;
      rec_first_r   <= 1'b0;
      tready_r      <= 1'b0;
    end else begin
      halted_r      <= halted_nxt;
      pend_valid_r  <= pend_valid_nxt;
      pend_behind_r <= pend_behind_nxt;
      expected_r    <= expected_nxt;
      started_r     <= started_nxt;
      final_done_r  <= final_done_nxt;
      erased_map_r  <= erased_map_nxt;
      erased_run_r  <= erased_run_nxt;
      round_timer_r <= round_timer_nxt;
      frame_age_r   <= frame_age_nxt;
      timeout_due_r <= timeout_due_nxt;
      start_timer_r <= start_timer_nxt;
      rec_valid_r   <= rec_valid_nxt;
      rec_first_r   <= rec_first_nxt;
      tready_r      <= tready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r <= rec_nxt;
  end

  // Count frame errors, except after FINAL where every frame is late
  assign count_crc    = crc_bad && active && !final_done_r;
  assign count_header = header_bad && active && !final_done_r;
  assign count_length = length_bad && active && !final_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_ok_r        <= 1'b0;
      count_crc_r       <= 1'b0;
      count_length_r    <= 1'b0;
      count_header_r    <= 1'b0;
      count_duplicate_r <= 1'b0;
      count_late_r      <= 1'b0;
      count_timeout_r   <= 1'b0;
      count_gap_r       <= 1'b0;
      lost_link_r       <= 1'b0;
      lost_start_r      <= 1'b0;
      first_round_r     <= 1'b0;
    end else begin
      count_ok_r        <= count_ok && active;
      count_crc_r       <= count_crc;
      count_length_r    <= count_length;
      count_header_r    <= count_header;
      count_duplicate_r <= count_duplicate && active;
      count_late_r      <= count_late && active;
      count_timeout_r   <= count_timeout && active;
      count_gap_r       <= count_gap && active;
      lost_link_r       <= lost_link && active;
      lost_start_r      <= lost_start && active;
      first_round_r     <= first_round;
    end
  end

  assign o_s_tready        = tready_r;
  assign o_rec_valid       = rec_valid_r;
  assign o_rec             = rec_r;
  assign o_first_round     = first_round_r;
  assign o_lost_link       = lost_link_r;
  assign o_lost_start      = lost_start_r;
  assign o_count_ok        = count_ok_r;
  assign o_count_crc       = count_crc_r;
  assign o_count_length    = count_length_r;
  assign o_count_header    = count_header_r;
  assign o_count_duplicate = count_duplicate_r;
  assign o_count_late      = count_late_r;
  assign o_count_timeout   = count_timeout_r;
  assign o_count_gap       = count_gap_r;

  // Assertions
`ifndef SYNTHESIS
  a_run_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run |-> i_enable && !i_patch_lost)
  else $error("run is high while disabled or lost");

  a_ready_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_initializing) |-> !o_s_tready)
  else $error("stream ready during the initialization pass");

  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ))
  else $error("record changed while detection was busy");

  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run || i_start)
    emit |=> expected_r == $past(
      expected_r
  ) + 1'b1)
  else $error("expected round did not step by one");

  a_order_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_valid_r |-> round_equal == (round_r == expected_r) && round_ahead == (round_r > expected_r)
      && round_recent == (expected_r - round_r <= HISTORY_SPAN)
      && gap_fits == (round_r - expected_r <= ROUND_W'(i_link_limit)))
  else $error("registered round order is stale");

  a_expected_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> expected_step == expected_r + 1'b1)
  else $error("expected round stepped by a stale carry");

  a_timeout_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout_due_nxt == (timer_running && round_timer_nxt >= TIMER_W'(i_round_timeout)))
  else $error("timeout decided apart from the timer");

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {count_ok, count_duplicate, count_gap, count_timeout}
  ) && !(count_late && (count_duplicate || count_gap || count_timeout)))
  else $error("more than one sequencing event in a cycle");

  a_frame_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_valid_r |-> !o_s_tready)
  else $error("stream ready while a frame waits for sequencing");

  a_one_frame_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_good |-> !pend_valid_r)
  else $error("a frame ended while another waited for sequencing");

  a_stream_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_s_tvalid, o_s_tready}
  ) && (!i_s_tvalid || !$isunknown(
      i_s_tlast
  )))
  else $error("stream handshake is unknown");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_start, i_initializing, i_rec_ready}
  ))
  else $error("ingest control is unknown");
`endif

endmodule
