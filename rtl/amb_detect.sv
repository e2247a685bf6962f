// Detection events of one stabilizer type

module amb_detect
  import amb_pkg::*;
#(
    parameter  stab_type_e  TYPE  = TYPE_X,
    localparam int unsigned HOT_W = 9
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_run,
    input  logic                     i_start,
    input  logic        [DIST_W-1:0] i_distance,
    input  basis_e                   i_init_basis,
    input  logic        [ HOT_W-1:0] i_hot_threshold,
    input  logic                     i_valid,
    output logic                     o_ready,
    input  round_rec_t               i_rec,
    output logic                     o_valid,
    output detect_out_t              o_out,
    output logic                     o_hot_rise,
    output logic                     o_init_done
);

  // Final parity pass, a few ancillas a cycle
  localparam int unsigned PARITY_LANES = 4;
  localparam int unsigned GROUPS = (MAX_ANC + PARITY_LANES - 1) / PARITY_LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned LANE_W = $clog2(PARITY_LANES);
  localparam int unsigned DISTANCES = (MAX_DISTANCE - MIN_DISTANCE) / 2 + 1;

  // Hot history
  localparam int unsigned HISTORY = QUEUE_ROUNDS;
  localparam int unsigned HISTORY_W = QUEUE_ADDR_W;
  localparam logic [HISTORY_W-1:0] HISTORY_LAST = HISTORY_W'(HISTORY - 1);

  function automatic int unsigned distance_of(int unsigned k);
    return MIN_DISTANCE + 2 * k;
  endfunction

  // Qubit index of this type's ancilla 0
  function automatic int unsigned flag_base(int unsigned d);
    return d * d + ((TYPE == TYPE_Z) ? (d * d - 1) / 2 : 0);
  endfunction

  // Whether a basis fixes or measures this type's stabilizers
  function automatic logic covers(basis_e basis);
    return (basis == BASIS_Z) ? (TYPE == TYPE_Z) : (TYPE == TYPE_X);
  endfunction

  typedef enum logic [2:0] {
    STATE_INIT,
    STATE_IDLE,
    STATE_PARITY,
    STATE_FOLD,
    STATE_EVENTS,
    STATE_OLD,
    STATE_COUNT,
    STATE_OUT
  } state_e;

  state_e                                                        state_r;
  state_e                                                        state_nxt;

  // Captured record
  round_status_e                                                 status_r;
  basis_e                                                        basis_r;
  logic          [     MAX_ANC-1:0]                              synd_r;
  logic          [    MAX_DATA-1:0]                              data_r;
  logic          [     MAX_ANC-1:0]                              anc_leak_r;
  logic          [     MAX_ANC-1:0]                              anc_erase_r;
  logic          [    MAX_DATA-1:0]                              data_leak_r;
  logic          [    MAX_DATA-1:0]                              data_erase_r;
  logic          [     MAX_ANC-1:0]                              anc_leak;
  logic          [     MAX_ANC-1:0]                              anc_erase;
  logic                                                          take;

  // Geometry
  geom_shape_t                                                   shape;
  logic          [      DATA_W-1:0]                              data_count;
  geom_pos_t     [PARITY_LANES-1:0]                              pos_r;
  geom_pos_t     [PARITY_LANES-1:0]                              pos_nxt;
  logic          [     MAX_ANC-1:0]                              anc_mask;
  logic          [    MAX_DATA-1:0]                              data_mask;
  logic          [    MAX_DATA-1:0]                              row0_mask;
  logic          [    MAX_DATA-1:0]                              col0_mask;
  logic          [     GROUP_W-1:0]                              group_r;
  logic          [     GROUP_W-1:0]                              group_nxt;
  logic          [         ANC_W:0]                              group_end;
  logic                                                          group_last;
  logic          [PARITY_LANES-1:0][SPACE_SLOTS-1:0]             support_valid;
  logic          [PARITY_LANES-1:0][SPACE_SLOTS-1:0][DATA_W-1:0] support;
  logic          [PARITY_LANES-1:0][SPACE_SLOTS-1:0]             support_valid_r;
  logic          [PARITY_LANES-1:0][SPACE_SLOTS-1:0][DATA_W-1:0] support_r;
  logic          [     GROUP_W-1:0]                              support_group_r;
  logic                                                          support_live_r;
  logic          [     MAX_ANC-1:0]                              final_synd_r;

  // Experiment state
  logic                                                          first_r;
  logic          [     MAX_ANC-1:0]                              prev_synd_r;
  logic          [     MAX_ANC-1:0]                              prev_synd_nxt;
  logic          [     MAX_ANC-1:0]                              events_r;
  logic          [     MAX_ANC-1:0]                              events_nxt;
  logic                                                          raw_parity_r;
  logic                                                          raw_parity_nxt;
  logic          [   HISTORY_W-1:0]                              hist_addr_r;
  logic                                                          hist_full_r;
  logic          [     MAX_ANC-1:0]                              old_row_r;
  logic          [     MAX_ANC-1:0][      HOT_W-1:0]             count_r;
  logic          [     MAX_ANC-1:0][      HOT_W-1:0]             count_nxt;
  logic          [     MAX_ANC-1:0]                              hot_r;
  logic          [     MAX_ANC-1:0]                              hot_nxt;
  logic          [     MAX_ANC-1:0]                              hot_prev_r;
  logic                                                          counted;

  // History RAM port
  logic                                                          ram_en;
  logic                                                          ram_we;
  logic          [   HISTORY_W-1:0]                              ram_addr;
  logic          [     MAX_ANC-1:0]                              ram_wdata;
  logic          [     MAX_ANC-1:0]                              ram_rdata;
  logic          [   HISTORY_W-1:0]                              init_count_r;
  logic                                                          init_done_r;

  // Output
  logic                                                          valid_r;
  detect_out_t                                                   out_r;
  detect_out_t                                                   out_nxt;
  logic                                                          hot_rise_r;
  logic                                                          hot_rise_nxt;
  logic                                                          ready_r;
  logic                                                          ready_nxt;

  // Ancilla count and logical supports of the configured distance
  amb_geom_shape #(
      .TYPE(TYPE)
  ) u_shape (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_distance  (i_distance),
      .o_shape     (shape),
      .o_data_count(data_count),
      .o_row0_mask (row0_mask),
      .o_col0_mask (col0_mask)
  );

  always_comb begin
    for (int a = 0; a < MAX_ANC; a++) begin
      anc_mask[a] = (ANC_W'(a) < shape.anc_count);
    end
    for (int q = 0; q < MAX_DATA; q++) begin
      data_mask[q] = (DATA_W'(q) < data_count);
    end
  end

  // Walk the ancilla rows a group at a time, from ancilla 0 on entry to the parity pass
  always_comb begin
    geom_pos_t pos;
    pos        = (state_r == STATE_IDLE) ? '0 : geom_step(pos_r[PARITY_LANES-1], shape.width);
    pos_nxt[0] = pos;
    for (int lane = 1; lane < PARITY_LANES; lane++) begin
      pos           = geom_step(pos, shape.width);
      pos_nxt[lane] = pos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE || state_r == STATE_PARITY) begin
      pos_r <= pos_nxt;
    end
  end

  // Supports of the ancillas of one group
  for (genvar lane = 0; lane < PARITY_LANES; lane++) begin : g_lane
    logic                   anc_valid;
    logic [SPACE_SLOTS-1:0] corner_valid;

    amb_geom_anc #(
        .TYPE(TYPE)
    ) u_anc (
        .i_shape       (shape),
        .i_anc         ({group_r, LANE_W'(lane)}),
        .i_pos         (pos_r[lane]),
        .o_anc_valid   (anc_valid),
        .o_slot_exists (),
        .o_slot_anc    (),
        .o_corner_valid(corner_valid),
        .o_corner_data (support[lane]),
        .o_corner_bound(),
        .o_bound_exists(),
        .o_bound_canon ()
    );

    assign support_valid[lane] = anc_valid ? corner_valid : '0;

`ifndef SYNTHESIS
    a_support_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == STATE_PARITY && anc_valid |-> !$isunknown(
        support[lane]
    ))
    else $error("ancilla support is unknown");
`endif
  end

  // Pick the ancilla flags out of the qubit flags
  always_comb begin
    anc_leak  = '0;
    anc_erase = '0;
    for (int k = 0; k < DISTANCES; k++) begin
      if (shape.distance == DIST_W'(distance_of(k))) begin
        for (int a = 0; a < (distance_of(k) * distance_of(k) - 1) / 2; a++) begin
          anc_leak[a]  = i_rec.leak[flag_base(distance_of(k))+a];
          anc_erase[a] = i_rec.erase[flag_base(distance_of(k))+a];
        end
      end
    end
  end

  assign take       = ready_r && i_valid;
  assign group_end  = {1'b0, group_r, LANE_W'(0)} + (ANC_W + 1)'(PARITY_LANES);
  assign group_last = (group_end >= {1'b0, shape.anc_count});
  assign counted    = (status_r != ROUND_FINAL);

  // Step the record through the stages
  always_comb begin
    state_nxt = state_r;
    group_nxt = group_r;
    case (state_r)
      STATE_INIT: begin
        if (init_count_r == HISTORY_LAST) begin
          state_nxt = STATE_IDLE;
        end
      end
      STATE_IDLE: begin
        if (take) begin
          group_nxt = '0;
          state_nxt = (i_rec.status == ROUND_FINAL) ? STATE_PARITY : STATE_EVENTS;
        end
      end
      STATE_PARITY: begin
        group_nxt = group_r + 1'b1;
        if (group_last) begin
          state_nxt = STATE_FOLD;
        end
      end
      STATE_FOLD:   state_nxt = STATE_EVENTS;
      STATE_EVENTS: state_nxt = STATE_OLD;
      STATE_OLD:    state_nxt = STATE_COUNT;
      STATE_COUNT:  state_nxt = STATE_OUT;
      STATE_OUT:    state_nxt = STATE_IDLE;
      default:      state_nxt = STATE_IDLE;
    endcase
    if (!i_run && state_r != STATE_INIT) begin
      state_nxt = STATE_IDLE;
    end
  end

  // Count out the initialization pass. The hot history is not written during it, because a
  // row is read only once the history has filled since the last start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= STATE_INIT;
      group_r      <= '0;
      init_count_r <= '0;
      init_done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      group_r <= group_nxt;
      if (state_r == STATE_INIT) begin
        init_count_r <= init_count_r + 1'b1;
        if (init_count_r == HISTORY_LAST) begin
          init_done_r <= 1'b1;
        end
      end
    end
  end

  // Capture the record
  always_ff @(posedge i_clk) begin
    if (take) begin
      status_r     <= i_rec.status;
      first_r      <= (i_rec.round == '0);
      basis_r      <= i_rec.basis;
      synd_r       <= (TYPE == TYPE_X) ? i_rec.synd_x : i_rec.synd_z;
      data_r       <= i_rec.data_bits;
      anc_leak_r   <= anc_leak;
      anc_erase_r  <= anc_erase;
      data_leak_r  <= (i_rec.status == ROUND_NORMAL) ? i_rec.leak[MAX_DATA-1:0] & data_mask : '0;
      data_erase_r <= (i_rec.status == ROUND_NORMAL) ? i_rec.erase[MAX_DATA-1:0] & data_mask : '0;
    end
  end

  // Register the supports, then fold the data bits of each into the final syndrome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      support_live_r <= 1'b0;
    end else begin
      support_live_r <= (state_r == STATE_PARITY);
    end
  end

  always_ff @(posedge i_clk) begin
    support_r       <= support;
    support_valid_r <= support_valid;
    support_group_r <= group_r;
  end

  // Pad the data bits to every value a support index can take
  logic [(1<<DATA_W)-1:0] data_padded;

  assign data_padded = (1 << DATA_W)'(data_r);

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE) begin
      final_synd_r <= '0;
    end else if (support_live_r) begin
      for (int lane = 0; lane < PARITY_LANES; lane++) begin
        logic        parity;
        int unsigned anc;
        parity = 1'b0;
        for (int slot = 0; slot < SPACE_SLOTS; slot++) begin
          parity ^= support_valid_r[lane][slot] && data_padded[support_r[lane][slot]];
        end
        anc = int'({support_group_r, LANE_W'(lane)});
        if (anc < MAX_ANC) begin
          final_synd_r[anc] <= parity && anc_mask[anc];
        end
      end
    end
  end

  // Form the events against the previous round
  always_comb begin
    logic [MAX_ANC-1:0] synd;
    logic               no_events;
    synd           = prev_synd_r;
    no_events      = 1'b0;
    prev_synd_nxt  = prev_synd_r;
    raw_parity_nxt = 1'b0;
    case (status_r)
      ROUND_NORMAL: begin
        synd          = synd_r & anc_mask;
        prev_synd_nxt = synd;
        no_events     = first_r && !covers(i_init_basis);
      end
      ROUND_ERASED: begin
        synd      = prev_synd_r;
        no_events = 1'b1;
      end
      ROUND_FINAL: begin
        synd      = final_synd_r;
        no_events = !covers(basis_r) || (first_r && !covers(i_init_basis));
        if (covers(basis_r)) begin
          raw_parity_nxt = ^(data_r & ((basis_r == BASIS_Z) ? row0_mask : col0_mask));
        end
      end
      default: no_events = 1'b1;
    endcase
    events_nxt = no_events ? '0 : (synd ^ prev_synd_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_synd_r <= '0;
    end else begin
      if (i_start) begin
        prev_synd_r <= '0;
      end else if (state_r == STATE_EVENTS) begin
        prev_synd_r <= prev_synd_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_EVENTS) begin
      events_r     <= events_nxt;
      raw_parity_r <= raw_parity_nxt;
    end
  end

  // Read the row that leaves the window, write the new row in its place
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = hist_addr_r;
    ram_wdata = events_r;
    if (state_r == STATE_EVENTS && status_r != ROUND_FINAL) begin
      ram_en = 1'b1;
    end else if (state_r == STATE_COUNT && counted) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
  end

  amb_ram_1p #(
      .WORDS(HISTORY),
      .WIDTH(MAX_ANC)
  ) u_history (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask('1),
      .o_rdata(ram_rdata)
  );

  // Rounds before the experiment's round 0 read as zero
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_OLD) begin
      old_row_r <= hist_full_r ? ram_rdata : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_addr_r <= '0;
      hist_full_r <= 1'b0;
    end else if (i_start) begin
      hist_addr_r <= '0;
      hist_full_r <= 1'b0;
    end else if (state_r == STATE_COUNT && counted) begin
      hist_addr_r <= hist_addr_r + 1'b1;
      if (hist_addr_r == HISTORY_LAST) begin
        hist_full_r <= 1'b1;
      end
    end
  end

  // Update the counts over the window
  always_comb begin
    for (int a = 0; a < MAX_ANC; a++) begin
      count_nxt[a] = count_r[a] + HOT_W'(events_r[a]) - HOT_W'(old_row_r[a]);
      hot_nxt[a]   = anc_mask[a] && (count_nxt[a] > i_hot_threshold);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      hot_r      <= '0;
      hot_prev_r <= '0;
    end else if (i_start) begin
      count_r    <= '0;
      hot_r      <= '0;
      hot_prev_r <= '0;
    end else if (state_r == STATE_COUNT && counted) begin
      count_r    <= count_nxt;
      hot_r      <= hot_nxt;
      hot_prev_r <= hot_r;
    end
  end

  // Weigh the time edges and assemble the output
  always_comb begin
    out_nxt            = '0;
    out_nxt.status     = status_r;
    out_nxt.basis      = basis_r;
    out_nxt.raw_parity = raw_parity_r;
    out_nxt.events     = events_r;
    out_nxt.data_leak  = data_leak_r;
    out_nxt.data_erase = data_erase_r;
    hot_rise_nxt       = 1'b0;
    if (counted) begin
      out_nxt.hot  = hot_r;
      hot_rise_nxt = |(hot_r & ~hot_prev_r);
    end
    for (int a = 0; a < MAX_ANC; a++) begin
      if (!anc_mask[a]) begin
        out_nxt.time_code[a] = CODE_ERASED;
      end else if (status_r == ROUND_FINAL) begin
        out_nxt.time_code[a] = CODE_NORMAL;
      end else if (status_r == ROUND_ERASED || anc_erase_r[a] || hot_r[a]) begin
        out_nxt.time_code[a] = CODE_ERASED;
      end else if (anc_leak_r[a]) begin
        out_nxt.time_code[a] = CODE_LEAKED;
      end else begin
        out_nxt.time_code[a] = CODE_NORMAL;
      end
    end
  end

  assign ready_nxt = (state_nxt == STATE_IDLE) && !take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      hot_rise_r <= 1'b0;
      ready_r    <= 1'b0;
    end else begin
      valid_r    <= (state_r == STATE_OUT) && i_run;
      hot_rise_r <= (state_r == STATE_OUT) && i_run && hot_rise_nxt;
      ready_r    <= ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_OUT) begin
      out_r <= out_nxt;
    end
  end

  assign o_ready     = ready_r;
  assign o_valid     = valid_r;
  assign o_out       = out_r;
  assign o_hot_rise  = hot_rise_r;
  assign o_init_done = init_done_r;

  // Assertions
`ifndef SYNTHESIS
  a_take_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> state_r == STATE_IDLE)
  else $error("record taken while busy");

  a_no_record_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_ready)
  else $error("ready before the history was cleared");

  logic counts_in_range;

  always_comb begin
    counts_in_range = 1'b1;
    for (int a = 0; a < MAX_ANC; a++) begin
      if (count_nxt[a] > HOT_W'(HISTORY)) begin
        counts_in_range = 1'b0;
      end
    end
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_COUNT && counted |-> counts_in_range)
  else $error("hot count out of range, history and counts disagree");

  a_output_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid)
  else $error("detection output longer than one cycle");

  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && o_ready |-> !$isunknown(
      {i_rec.status, i_rec.basis}
  ))
  else $error("record status is unknown");
`endif

endmodule
