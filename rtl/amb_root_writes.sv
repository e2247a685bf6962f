// Root table write buffer

module amb_root_writes #(
    parameter  int unsigned ADDR_W  = amb_pkg::NODE_W,
    parameter  int unsigned ENTRY_W = 32,
    parameter  int unsigned WRITES  = 2 * amb_pkg::LANES,
    parameter  int unsigned TROW_W  = 4,
    parameter  int unsigned WORD_W  = ADDR_W - 2,
    localparam int unsigned ROWS    = 2,
    localparam int unsigned BUFFER  = ROWS * WRITES,
    localparam int unsigned BANKS   = 4,
    localparam int unsigned BANK_W  = 2,
    localparam int unsigned PORTS   = 2
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_flush,
    // Writes of the request that fires, into an empty row
    input  logic                                        i_fire,
    input  logic [WRITES-1:0]                           i_new_valid,
    input  logic [WRITES-1:0][ ADDR_W-1:0]              i_new_addr,
    input  logic [WRITES-1:0][ENTRY_W-1:0]              i_new_data,
    input  logic [TROW_W-1:0]                           i_new_trow,
    output logic                                        o_free,
    output logic                                        o_empty,
    // Waiting writes, the older row first
    output logic [BUFFER-1:0]                           o_wait,
    output logic [BUFFER-1:0][ ADDR_W-1:0]              o_addr,
    // Bank ports of the writes granted in this cycle, chosen in the cycle before
    output logic [ BANKS-1:0][  PORTS-1:0]              o_port_en,
    output logic [ BANKS-1:0][  PORTS-1:0][ WORD_W-1:0] o_port_word,
    output logic [ BANKS-1:0][  PORTS-1:0][ENTRY_W-1:0] o_port_data,
    // Landings for the touched roots
    output logic                                        o_land,
    output logic [  ROWS-1:0]                           o_land_valid,
    output logic [  ROWS-1:0]                           o_done_valid,
    output logic [  ROWS-1:0][ TROW_W-1:0]              o_trow
);

  typedef struct packed {
    logic               valid;
    logic [ADDR_W-1:0]  addr;
    logic [ENTRY_W-1:0] data;
  } write_t;

  localparam int unsigned OLDER = 0;
  localparam int unsigned NEWER = 1;

  write_t [  ROWS-1:0][WRITES-1:0]              write_r;
  logic   [BUFFER-1:0]                          grantable;
  logic   [BUFFER-1:0]                          grant_r;
  logic   [BUFFER-1:0]                          grant_nxt;
  logic   [BUFFER-1:0]                          next_valid;
  write_t [BUFFER-1:0]                          next_write;
  logic   [ BANKS-1:0][ PORTS-1:0]              port_en_r;
  logic   [ BANKS-1:0][ PORTS-1:0][ WORD_W-1:0] port_word_r;
  logic   [ BANKS-1:0][ PORTS-1:0][ENTRY_W-1:0] port_data_r;
  logic   [ BANKS-1:0][ PORTS-1:0]              port_en_nxt;
  logic   [ BANKS-1:0][ PORTS-1:0][ WORD_W-1:0] port_word_nxt;
  logic   [ BANKS-1:0][ PORTS-1:0][ENTRY_W-1:0] port_data_nxt;
  logic                                         write_fresh_r;
  logic   [  ROWS-1:0][TROW_W-1:0]              write_trow_r;
  logic   [  ROWS-1:0]                          row_busy;
  logic   [  ROWS-1:0]                          row_left;
  logic   [  ROWS-1:0][WRITES-1:0]              row_replaced;
  logic   [  ROWS-1:0][WRITES-1:0]              row_clear;
  logic                                         move_down;

  // Rows in use, and rows that keep a write after this cycle
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      row_busy[r] = 1'b0;
      row_left[r] = 1'b0;
      for (int w = 0; w < WRITES; w++) begin
        row_busy[r] = row_busy[r] | write_r[r][w].valid;
        row_left[r] = row_left[r] | (write_r[r][w].valid && !row_clear[r][w]);
      end
    end
  end

  // Fire into the newer row, which moves down once the older row has emptied
  // A fixed destination keeps the row choice off the resolve's path into the buffer.
  assign o_free    = !row_busy[NEWER];
  assign o_empty   = !row_busy[OLDER] && !row_busy[NEWER];
  assign move_down = !row_left[OLDER] && row_left[NEWER];

  // Present the older row first
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int w = 0; w < WRITES; w++) begin
        o_wait[r*WRITES+w]    = write_r[r][w].valid;
        grantable[r*WRITES+w] = write_r[r][w].valid && !(r == NEWER && write_fresh_r);
        o_addr[r*WRITES+w]    = write_r[r][w].addr;
      end
    end
  end

  // Writes that can be granted in the next cycle, at their places after this cycle
  // A row that moves down takes the older places. The newer row cannot fire while it is busy, and
  // a row written by a fire is fresh in the next cycle, so no fire enters these sets.
  always_comb begin
    for (int w = 0; w < WRITES; w++) begin
      if (move_down) begin
        next_write[w]        = write_r[NEWER][w];
        next_valid[w]        = write_r[NEWER][w].valid && !row_clear[NEWER][w];
        next_write[WRITES+w] = write_r[NEWER][w];
        next_valid[WRITES+w] = 1'b0;
      end else begin
        next_write[w]        = write_r[OLDER][w];
        next_valid[w]        = write_r[OLDER][w].valid && !row_clear[OLDER][w];
        next_write[WRITES+w] = write_r[NEWER][w];
        next_valid[WRITES+w] = write_r[NEWER][w].valid && !row_clear[NEWER][w];
      end
    end
  end

  // Give each bank's two ports to its first two writes, the older row first
  always_comb begin
    grant_nxt     = '0;
    port_en_nxt   = '0;
    port_word_nxt = '0;
    port_data_nxt = '0;
    for (int b = 0; b < BANKS; b++) begin
      logic [BUFFER-1:0] on_bank;
      logic [BUFFER-1:0] one_before;
      logic [BUFFER-1:0] two_before;
      logic [BUFFER-1:0] first;
      logic [BUFFER-1:0] second;
      for (int i = 0; i < BUFFER; i++) begin
        on_bank[i] = next_valid[i] && next_write[i].addr[BANK_W-1:0] == BANK_W'(b);
      end
      one_before = '0;
      two_before = '0;
      for (int i = 1; i < BUFFER; i++) begin
        one_before[i] = one_before[i-1] | on_bank[i-1];
        two_before[i] = two_before[i-1] | (on_bank[i-1] & one_before[i-1]);
      end
      first             = on_bank & ~one_before;
      second            = on_bank & one_before & ~two_before;
      grant_nxt         = grant_nxt | first | second;
      port_en_nxt[b][0] = first != '0;
      port_en_nxt[b][1] = second != '0;
      for (int i = 0; i < BUFFER; i++) begin
        port_word_nxt[b][0] = port_word_nxt[b][0]
            | ({WORD_W{first[i]}} & WORD_W'(next_write[i].addr >> BANK_W));
        port_data_nxt[b][0] = port_data_nxt[b][0] | ({ENTRY_W{first[i]}} & next_write[i].data);
        port_word_nxt[b][1] = port_word_nxt[b][1]
            | ({WORD_W{second[i]}} & WORD_W'(next_write[i].addr >> BANK_W));
        port_data_nxt[b][1] = port_data_nxt[b][1] | ({ENTRY_W{second[i]}} & next_write[i].data);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      grant_r   <= '0;
      port_en_r <= '0;
    end else begin
      grant_r   <= grant_nxt;
      port_en_r <= port_en_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    port_word_r <= port_word_nxt;
    port_data_r <= port_data_nxt;
  end

  assign o_port_en   = port_en_r;
  assign o_port_word = port_word_r;
  assign o_port_data = port_data_r;

  // Replace a waiting write by the newer write to its word, in the cycle in which the newer row
  // is fresh and cannot be granted
  always_comb begin
    row_replaced = '0;
    for (int w = 0; w < WRITES; w++) begin
      for (int n = 0; n < WRITES; n++) begin
        if (write_fresh_r && write_r[NEWER][n].valid && write_r[OLDER][w].valid
            && write_r[OLDER][w].addr == write_r[NEWER][n].addr) begin
          row_replaced[OLDER][w] = 1'b1;
        end
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      row_clear[r] = grant_r[r*WRITES+:WRITES] | row_replaced[r];
    end
  end

  // Landings and emptied rows
  always_comb begin
    o_land = grant_r != '0;
    for (int r = 0; r < ROWS; r++) begin
      o_land_valid[r] = grant_r[r*WRITES+:WRITES] != '0;
      o_done_valid[r] = row_busy[r] && !row_left[r];
    end
  end
  assign o_trow = write_trow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_r       <= '0;
      write_fresh_r <= 1'b0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        for (int w = 0; w < WRITES; w++) begin
          if (row_clear[r][w]) begin
            write_r[r][w].valid <= 1'b0;
          end
        end
      end
      if (move_down) begin
        write_r[OLDER] <= write_r[NEWER];
        for (int w = 0; w < WRITES; w++) begin
          write_r[OLDER][w].valid <= write_r[NEWER][w].valid && !row_clear[NEWER][w];
          write_r[NEWER][w].valid <= 1'b0;
        end
      end
      write_fresh_r <= 1'b0;
      if (i_fire && i_new_valid != '0) begin
        for (int w = 0; w < WRITES; w++) begin
          write_r[NEWER][w] <= '{
              valid: i_new_valid[w],
              addr: i_new_addr[w],
              data: i_new_data[w]
          };
        end
        write_fresh_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (move_down) begin
      write_trow_r[OLDER] <= write_trow_r[NEWER];
    end
    if (i_fire) begin
      write_trow_r[NEWER] <= i_new_trow;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_fire_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_fire |-> o_free)
  else $error("root table fired with no empty write buffer row");

  a_fresh_granted_never :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_r & ~grantable) == '0)
  else $error("root table granted a write that cannot be granted");

  logic words_distinct;

  always_comb begin
    words_distinct = 1'b1;
    for (int first = 0; first < BUFFER; first++) begin
      for (int second = first + 1; second < BUFFER; second++) begin
        if (grantable[first] && grantable[second] && o_addr[first] == o_addr[second]) begin
          words_distinct = 1'b0;
        end
      end
    end
  end

  a_one_write_per_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) words_distinct)
  else $error("root table write buffer holds two writes of one word");
`endif

endmodule
