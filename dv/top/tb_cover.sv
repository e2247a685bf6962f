// Test plan cover points

package tb_cover_pkg;

  localparam int MAX_INSTANCES = 4;

  // State that each instance's cover module shares with its neighbours
  bit present[MAX_INSTANCES];
  bit decoding[MAX_INSTANCES];

endpackage

module tb_cover
  import tb_pkg::*;
  import tb_cover_pkg::*;
#(
    parameter string PREFIX = ""
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic [31:0] s_tdata,
    input logic        s_tlast,
    input logic        stall,
    input logic [ 2:0] stall_reason,
    input logic        ff_req_valid,
    input logic        ff_req_ready,
    input logic        ff_rsp_valid,
    input logic        ff_rsp_ready,
    input logic        trace_x_valid,
    input logic [ 1:0] trace_x_kind,
    input logic [31:0] trace_x_round,
    input logic [ 6:0] trace_x_index,
    input logic [ 1:0] trace_x_marks,
    input logic        trace_z_valid,
    input logic [ 1:0] trace_z_kind,
    input logic [31:0] trace_z_round,
    input logic [ 6:0] trace_z_index,
    input logic [ 1:0] trace_z_marks
);

  localparam int SYND_BITS = 128;
  localparam logic [3:0] FRAME_ROUND = 4'd1;
  localparam logic [3:0] FRAME_FINAL = 4'd2;
  localparam logic [7:0] FRAME_MAGIC = 8'hA5;

  // Count a word offered within the last two rounds as traffic
  localparam int TRAFFIC_CYCLES = 160;

  // An ancilla counts as stuck once it has flipped in more rounds in a row than
  // the default HOT_THRESHOLD of 128, so the hot detector must have marked it.
  localparam int STUCK_ROUNDS = 129;

  // Experiment state seen at the ports
  logic                 idle;
  int                   distance = 0;
  int                   word_index = 0;
  logic [         31:0] header;
  int                   frame_round;
  logic [SYND_BITS-1:0] synd;
  logic [SYND_BITS-1:0] prev_synd;
  int                   prev_round = -1;
  int                   top_round = -1;
  bit                   lost_rounds                    [int];
  int                   flip_run                       [SYND_BITS];
  int                   longest_run = 0;
  int                   time_rounds                    [        2] [$];
  int                   outstanding = 0;
  int                   quiet = TRAFFIC_CYCLES;

  // Neighbours in a multi-instance bench
  int                   instance_id = -1;
  logic                 neighbours_decoding = 1'b0;

  // Events for the cover properties
  logic                 lost_in_buffer = 1'b0;
  logic                 boundary_cluster = 1'b0;
  logic                 depth_stall;

  // Matches of each cover property
  int                   hits_lost_round_in_buffer = 0;
  int                   hits_stuck_ancilla = 0;
  int                   hits_boundary_cluster = 0;
  int                   hits_stall_with_ff_pending = 0;
  int                   hits_marks_applied = 0;
  int                   hits_marks_overflow = 0;
  int                   hits_reset_beside_decoding = 0;

  assign idle        = !rst_n || stall_reason == REASON_DISABLED;
  assign depth_stall = stall && stall_reason == REASON_DEPTH;

  // Take the instance number from a prefix such as "i2_"
  initial begin
    if (PREFIX.len() >= 2 && PREFIX[1] >= "0" && PREFIX[1] < 8'("0" + MAX_INSTANCES)) begin
      instance_id          = int'(PREFIX[1] - "0");
      present[instance_id] = 1'b1;
    end
  end

  // Check a marker's buffer region for lost rounds
  function automatic logic buffer_has_lost(int first, int count);
    foreach (lost_rounds[round]) begin
      if (round >= first + count && round < first + 2 * count) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check for a time-like correction across the commit boundary
  function automatic logic crosses_boundary(int trace_type, int first, int count);
    for (int k = 0; k < time_rounds[trace_type].size(); k++) begin
      if (time_rounds[trace_type][k] == first + count - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic others_decoding();
    int others = 0;
    for (int j = 0; j < MAX_INSTANCES; j++) begin
      if (j != instance_id && present[j]) begin
        if (!decoding[j]) return 1'b0;
        others++;
      end
    end
    return others > 0;
  endfunction

  task automatic end_frame();
    logic [SYND_BITS-1:0] flips;
    int                   bits;
    if (header[31:24] != FRAME_MAGIC) return;
    if (header[3:0] != FRAME_ROUND && header[3:0] != FRAME_FINAL) return;
    distance = int'(header[11:8]);
    bits     = distance * distance - 1;

    // Mark the rounds that a later round overtook
    for (int round = top_round + 1; round < frame_round; round++) lost_rounds[round] = 1'b1;
    if (frame_round > top_round) top_round = frame_round;
    if (header[3:0] != FRAME_ROUND) return;

    // Count consecutive flips of each ancilla
    flips = synd ^ prev_synd;
    for (int a = 0; a < SYND_BITS; a++) begin
      if (a < bits && frame_round == prev_round + 1 && flips[a]) flip_run[a]++;
      else flip_run[a] = 0;
      if (flip_run[a] > longest_run) longest_run = flip_run[a];
    end
    prev_synd  = synd;
    prev_round = frame_round;
  endtask

  task automatic clear_experiment();
    word_index = 0;
    prev_round = -1;
    top_round  = -1;
    lost_rounds.delete();
    foreach (flip_run[a]) flip_run[a] = 0;
    time_rounds[0].delete();
    time_rounds[1].delete();
  endtask

  always @(posedge clk) begin
    lost_in_buffer   <= 1'b0;
    boundary_cluster <= 1'b0;

    // Follow the experiment on the stream
    if (idle) begin
      clear_experiment();
    end else if (s_tvalid && s_tready) begin
      if (word_index == 0) begin
        header = s_tdata;
        synd   = '0;
      end else if (word_index == 1) begin
        frame_round = int'(s_tdata);
      end else if (word_index - 2 < SYND_BITS / 32) begin
        synd[(word_index-2)*32+:32] = s_tdata;
      end
      word_index++;
      if (s_tlast) begin
        end_frame();
        word_index = 0;
      end
    end

    // Judge each window's time-like corrections at its marker
    if (!idle && trace_x_valid) begin
      if (trace_x_kind == KIND_TIME) time_rounds[0].push_back(int'(trace_x_round));
      if (trace_x_kind == KIND_MARKER) begin
        if (trace_x_index == 7'(distance)) begin
          if (buffer_has_lost(int'(trace_x_round), distance)) lost_in_buffer <= 1'b1;
          if (crosses_boundary(0, int'(trace_x_round), distance)) boundary_cluster <= 1'b1;
        end
        time_rounds[0].delete();
      end
    end
    if (!idle && trace_z_valid) begin
      if (trace_z_kind == KIND_TIME) time_rounds[1].push_back(int'(trace_z_round));
      if (trace_z_kind == KIND_MARKER) begin
        if (trace_z_index == 7'(distance)) begin
          if (crosses_boundary(1, int'(trace_z_round), distance)) boundary_cluster <= 1'b1;
        end
        time_rounds[1].delete();
      end
    end

    // Count feed-forward requests without a response
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(ff_req_valid && ff_req_ready)
          - int'(ff_rsp_valid && ff_rsp_ready);
    end

    // Share the decoding state, counting a decoder that is behind as decoding
    if (s_tvalid) quiet <= 0;
    else if (quiet < TRAFFIC_CYCLES) quiet <= quiet + 1;
    if (instance_id >= 0) begin
      decoding[instance_id] <= rst_n && (!stall || stall_reason >= REASON_DEPTH);
      neighbours_decoding   <= others_decoding();
    end
  end

  // Count every match of a cover property in its action block, so that a simulator without
  // a coverage database gives the same counts as Verilator's user coverage points
  cover_lost_round_in_buffer :
  cover property (@(posedge clk) lost_in_buffer) hits_lost_round_in_buffer++;

  cover_stuck_ancilla :
  cover property (@(posedge clk) longest_run >= STUCK_ROUNDS) hits_stuck_ancilla++;

  cover_boundary_cluster :
  cover property (@(posedge clk) boundary_cluster) hits_boundary_cluster++;

  cover_stall_with_ff_pending :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      depth_stall
  ) && outstanding > 0)
    hits_stall_with_ff_pending++;

  // Mark bits are {OVERFLOW, APPLIED}
  cover_marks_applied :
  cover property (@(posedge clk) (trace_x_valid && trace_x_kind == KIND_MARKER && trace_x_marks[0])
                  || (trace_z_valid && trace_z_kind == KIND_MARKER && trace_z_marks[0]))
    hits_marks_applied++;

  cover_marks_overflow :
  cover property (@(posedge clk) (trace_x_valid && trace_x_kind == KIND_MARKER && trace_x_marks[1])
                  || (trace_z_valid && trace_z_kind == KIND_MARKER && trace_z_marks[1]))
    hits_marks_overflow++;

  cover_reset_beside_decoding :
  cover property (@(posedge clk) $fell(
      rst_n
  ) && quiet < TRAFFIC_CYCLES && neighbours_decoding)
    hits_reset_beside_decoding++;

  // Append the counts of this instance to the file of plusarg cover_counts
  final begin
    string path;
    string name;
    int    file;
    if ($value$plusargs("cover_counts=%s", path)) begin
      name = (PREFIX == "") ? "env" : PREFIX.substr(0, PREFIX.len() - 2);
      file = $fopen(path, "a");
      if (file == 0) begin
        $display("ERROR [%scover] cannot open %s for the cover point counts", PREFIX, path);
      end else begin
        $fdisplay(file, "%s lost_round_in_buffer %0d", name, hits_lost_round_in_buffer);
        $fdisplay(file, "%s stuck_ancilla %0d", name, hits_stuck_ancilla);
        $fdisplay(file, "%s boundary_cluster %0d", name, hits_boundary_cluster);
        $fdisplay(file, "%s stall_with_ff_pending %0d", name, hits_stall_with_ff_pending);
        $fdisplay(file, "%s marks_applied %0d", name, hits_marks_applied);
        $fdisplay(file, "%s marks_overflow %0d", name, hits_marks_overflow);
        $fdisplay(file, "%s reset_beside_decoding %0d", name, hits_reset_beside_decoding);
        $fclose(file);
      end
    end
  end

endmodule

bind tb_env tb_cover #(
    .PREFIX(PREFIX)
) cover_points (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_tvalid     (s_tvalid),
    .s_tready     (s_tready),
    .s_tdata      (s_tdata),
    .s_tlast      (s_tlast),
    .stall        (stall),
    .stall_reason (stall_reason),
    .ff_req_valid (ff_req_valid),
    .ff_req_ready (ff_req_ready),
    .ff_rsp_valid (ff_rsp_valid),
    .ff_rsp_ready (ff_rsp_ready),
    .trace_x_valid(trace_x_valid),
    .trace_x_kind (trace_x_kind),
    .trace_x_round(trace_x_round),
    .trace_x_index(trace_x_index),
    .trace_x_marks(trace_x_marks),
    .trace_z_valid(trace_z_valid),
    .trace_z_kind (trace_z_kind),
    .trace_z_round(trace_z_round),
    .trace_z_index(trace_z_index),
    .trace_z_marks(trace_z_marks)
);
