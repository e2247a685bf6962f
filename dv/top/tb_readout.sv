// Readout controller model

module tb_readout
  import tb_pkg::*;
#(
    parameter string NAME = "readout"
) (
    input  logic          clk,
    input  longint        cycle,
    output logic          tvalid,
    input  logic          tready,
    output logic   [31:0] tdata,
    output logic          tlast,
    output int            frames_sent
);

  // Stimulus
  int            frame_count = 0;
  longint        send_cycle       [$];
  int            frame_round      [$];
  int            first_word       [$];
  int            word_count       [$];
  logic   [31:0] words            [$];
  logic          lasts            [$];

  // Results
  longint        accept_cycle     [$];
  longint        round_accept     [int];

  // Run state
  logic          running = 1'b0;
  longint        origin = 0;
  int            gap_percent = 0;
  int            frame_index = 0;
  int            word_index = 0;
  int            gap_left = 0;
  longint        words_sent = 0;
  longint        stall_cycles = 0;

  initial begin
    tvalid      = 1'b0;
    tdata       = '0;
    tlast       = 1'b0;
    frames_sent = 0;
  end

  // Read one frame a line: send cycle, round, word count, tlast count and positions, words in hex
  task automatic load(string path);
    int            fd;
    int            code;
    longint        at;
    int            round;
    int            count;
    int            last_count;
    int            position;
    logic   [31:0] word;
    running     = 1'b0;
    frames_sent = 0;
    send_cycle.delete();
    frame_round.delete();
    first_word.delete();
    word_count.delete();
    words.delete();
    lasts.delete();
    accept_cycle.delete();
    round_accept.delete();
    frame_count = 0;
    fd          = $fopen(path, "r");
    if (fd == 0) begin
      error(NAME, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%d %d %d %d", at, round, count, last_count);
      if (code != 4) break;
      send_cycle.push_back(at);
      frame_round.push_back(round);
      first_word.push_back(words.size());
      word_count.push_back(count);
      for (int k = 0; k < count; k++) lasts.push_back(1'b0);
      for (int k = 0; k < last_count; k++) begin
        code = $fscanf(fd, "%d", position);
        if (code == 1 && position < count) lasts[first_word[$]+position] = 1'b1;
      end
      for (int k = 0; k < count; k++) begin
        code = $fscanf(fd, "%h", word);
        if (code != 1) begin
          error(NAME, $sformatf("%s: frame %0d is short", path, frame_count));
          break;
        end
        words.push_back(word);
      end
      accept_cycle.push_back(-1);
      frame_count++;
    end
    $fclose(fd);
  endtask

  task automatic start(longint start_cycle, int gaps);
    origin       = start_cycle;
    gap_percent  = gaps;
    frame_index  = 0;
    word_index   = 0;
    gap_left     = 0;
    words_sent   = 0;
    stall_cycles = 0;
    frames_sent  = 0;
    running      = 1'b1;
  endtask

  // Drop the rest of the stimulus, as the controller does when the core is reset
  task automatic abort();
    running     = 1'b0;
    frame_index = frame_count;
  endtask

  function automatic logic all_sent();
    return frame_index >= frame_count;
  endfunction

  always @(posedge clk) begin
    if (!running) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end else begin

      // Take the handshake of the cycle that ends here
      if (tvalid && tready) begin
        words_sent++;
        if (word_index == word_count[frame_index] - 1) begin
          accept_cycle[frame_index] = cycle;
          if (!round_accept.exists(frame_round[frame_index])) begin
            round_accept[frame_round[frame_index]] = cycle;
          end
          frame_index++;
          word_index = 0;
          frames_sent <= frame_index;
        end else begin
          word_index++;
        end
      end else if (tvalid) begin
        stall_cycles++;
      end

      // Present the next word, holding a word that was not taken
      if (tvalid && !tready) begin
        tvalid <= 1'b1;
      end else if (frame_index < frame_count && cycle - origin >= send_cycle[frame_index]) begin
        if (gap_left > 0) begin
          gap_left--;
          tvalid <= 1'b0;
          tlast  <= 1'b0;
        end else if ($urandom_range(99) < gap_percent) begin
          gap_left = $urandom_range(2);
          tvalid <= 1'b0;
          tlast  <= 1'b0;
        end else begin
          tvalid <= 1'b1;
          tdata  <= words[first_word[frame_index]+word_index];
          tlast  <= lasts[first_word[frame_index]+word_index];
        end
      end else begin
        tvalid <= 1'b0;
        tlast  <= 1'b0;
      end
    end
  end

endmodule
