// Root table write buffer

module amb_root_writes #(
    parameter  int unsigned ADDR_W  = amb_pkg::NODE_W,
    parameter  int unsigned ENTRY_W = 32,
    parameter  int unsigned WRITES  = 2 * amb_pkg::LANES,
    parameter  int unsigned TROW_W  = 4,
    localparam int unsigned ROWS    = 2,
    localparam int unsigned BUFFER  = ROWS * WRITES
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    // Writes of the request that fires, into an empty row
    input  logic                           i_fire,
    input  logic [WRITES-1:0]              i_new_valid,
    input  logic [WRITES-1:0][ ADDR_W-1:0] i_new_addr,
    input  logic [WRITES-1:0][ENTRY_W-1:0] i_new_data,
    input  logic [TROW_W-1:0]              i_new_trow,
    output logic                           o_free,
    output logic                           o_empty,
    // Bank requests, the older row first
    output logic [BUFFER-1:0]              o_wait,
    output logic [BUFFER-1:0]              o_valid,
    output logic [BUFFER-1:0][ ADDR_W-1:0] o_addr,
    output logic [BUFFER-1:0][ENTRY_W-1:0] o_data,
    input  logic [BUFFER-1:0]              i_grant,
    // Landings for the touched roots
    output logic                           o_land,
    output logic [  ROWS-1:0]              o_land_valid,
    output logic [  ROWS-1:0]              o_done_valid,
    output logic [  ROWS-1:0][ TROW_W-1:0] o_trow
);

  typedef struct packed {
    logic               valid;
    logic [ADDR_W-1:0]  addr;
    logic [ENTRY_W-1:0] data;
  } write_t;

  write_t [ROWS-1:0][WRITES-1:0] write_r;
  logic   [ROWS-1:0]             write_fresh_r;
  logic                          write_young_r;
  logic   [ROWS-1:0][TROW_W-1:0] write_trow_r;
  logic   [ROWS-1:0]             row_busy;
  logic   [ROWS-1:0][WRITES-1:0] row_grant;
  logic   [ROWS-1:0][WRITES-1:0] row_replaced;
  logic   [ROWS-1:0][WRITES-1:0] row_clear;
  logic                          fire_row;

  // Rows in use
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      row_busy[r] = 1'b0;
      for (int w = 0; w < WRITES; w++) begin
        row_busy[r] = row_busy[r] | write_r[r][w].valid;
      end
    end
  end

  assign o_free   = !row_busy[0] || !row_busy[1];
  assign o_empty  = !row_busy[0] && !row_busy[1];
  assign fire_row = row_busy[0];

  // Present the older row first
  always_comb begin
    for (int p = 0; p < BUFFER; p++) begin
      logic row;
      row        = (p < WRITES) ? !write_young_r : write_young_r;
      o_wait[p]  = write_r[row][p%WRITES].valid;
      o_valid[p] = write_r[row][p%WRITES].valid && !write_fresh_r[row];
      o_addr[p]  = write_r[row][p%WRITES].addr;
      o_data[p]  = write_r[row][p%WRITES].data;
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int w = 0; w < WRITES; w++) begin
        row_grant[r][w] = (r[0] == write_young_r) ? i_grant[WRITES+w] : i_grant[w];
      end
    end
  end

  // Replace a waiting write by the newer write to its word, in the cycle in which the newer row
  // is fresh and cannot be granted
  always_comb begin
    row_replaced = '0;
    for (int w = 0; w < WRITES; w++) begin
      for (int n = 0; n < WRITES; n++) begin
        if (write_fresh_r[write_young_r] && write_r[write_young_r][n].valid
            && write_r[!write_young_r][w].valid
            && write_r[!write_young_r][w].addr == write_r[write_young_r][n].addr) begin
          row_replaced[!write_young_r][w] = 1'b1;
        end
      end
    end
    row_clear = row_grant | row_replaced;
  end

  // Landings and emptied rows
  always_comb begin
    o_land = i_grant != '0;
    for (int r = 0; r < ROWS; r++) begin
      o_land_valid[r] = row_grant[r] != '0;
      o_done_valid[r] = row_busy[r];
      for (int w = 0; w < WRITES; w++) begin
        if (write_r[r][w].valid && !row_clear[r][w]) begin
          o_done_valid[r] = 1'b0;
        end
      end
    end
  end
  assign o_trow = write_trow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_r       <= '0;
      write_fresh_r <= '0;
      write_young_r <= 1'b0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        for (int w = 0; w < WRITES; w++) begin
          if (row_clear[r][w]) begin
            write_r[r][w].valid <= 1'b0;
          end
        end
      end
      write_fresh_r <= '0;
      if (i_fire && i_new_valid != '0) begin
        for (int w = 0; w < WRITES; w++) begin
          write_r[fire_row][w] <= '{
              valid: i_new_valid[w],
              addr: i_new_addr[w],
              data: i_new_data[w]
          };
        end
        write_fresh_r[fire_row] <= 1'b1;
        write_young_r           <= fire_row;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      write_trow_r[fire_row] <= i_new_trow;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_fire_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_fire |-> o_free)
  else $error("root table fired with no empty write buffer row");

  a_fresh_granted_never :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~o_valid) == '0)
  else $error("root table granted a write that cannot be granted");

  logic words_distinct;

  always_comb begin
    words_distinct = 1'b1;
    for (int first = 0; first < BUFFER; first++) begin
      for (int second = first + 1; second < BUFFER; second++) begin
        if (o_valid[first] && o_valid[second] && o_addr[first] == o_addr[second]) begin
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
