// APB master

module tb_apb_master
  import tb_pkg::*;
#(
    parameter int PORTS  = 1,
    parameter int ADDR_W = 12
) (
    input  logic                    pclk,
    input  logic                    presetn,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic [ADDR_W-1:0]       paddr,
    output logic [      31:0]       pwdata,
    output logic [       3:0]       pstrb,
    output logic [       2:0]       pprot,
    input  logic [      31:0]       prdata,
    input  logic                    pready,
    input  logic                    pslverr,
    input  logic [ PORTS-1:0]       core_rst_n,
    input  logic [ PORTS-1:0]       req,
    input  logic [ PORTS-1:0]       req_write,
    input  logic [ PORTS-1:0][11:0] req_addr,
    input  logic [ PORTS-1:0][31:0] req_wdata,
    input  logic [ PORTS-1:0][ 3:0] req_strb,
    input  logic [ PORTS-1:0][ 1:0] req_start,
    output logic [ PORTS-1:0]       done,
    output logic [ PORTS-1:0][31:0] rsp_rdata,
    output logic [ PORTS-1:0]       rsp_slverr,
    output logic [ PORTS-1:0]       rsp_aborted,
    output logic [ PORTS-1:0]       in_access
);

  localparam int READY_LIMIT = 4000;

  int     next_port = 0;
  longint accesses = 0;

  initial begin
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    done        = '0;
    rsp_rdata   = '0;
    rsp_slverr  = '0;
    rsp_aborted = '0;
    in_access   = '0;
  end

  // Place the port number above the instance's own 12 address bits
  function automatic logic [ADDR_W-1:0] bus_address(int port, logic [11:0] address);
    logic [ADDR_W-1:0] full;
    full = ADDR_W'(address);
    if (ADDR_W > 12) begin
      full = full | (ADDR_W'(port) << 12);
    end
    return full;
  endfunction

  task automatic transfer(int port);
    int   waited;
    logic aborted;

    // Hold the start until the chosen reset has ended
    if (req_start[port] == START_AFTER_CORE_RESET) begin
      do @(posedge pclk); while (!core_rst_n[port]);
    end else if (req_start[port] == START_AFTER_APB_RESET) begin
      do @(posedge pclk); while (!presetn);
    end else begin
      do @(posedge pclk); while (!presetn);
    end

    // Setup phase
    psel            <= 1'b1;
    penable         <= 1'b0;
    pwrite          <= req_write[port];
    paddr           <= bus_address(port, req_addr[port]);
    pwdata          <= req_write[port] ? req_wdata[port] : 32'd0;
    pstrb           <= req_write[port] ? req_strb[port] : 4'd0;
    pprot           <= 3'd0;
    in_access[port] <= 1'b1;
    @(posedge pclk);

    // Access phase
    aborted = 1'b0;
    penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge pclk);
      if (!presetn) begin
        aborted = 1'b1;
        break;
      end
      if (pready) begin
        break;
      end
      waited++;
      if (waited > READY_LIMIT) begin
        error("apb", $sformatf(
              "port %0d address 0x%03h: no PREADY in %0d cycles", port, req_addr[port], READY_LIMIT
              ));
        aborted = 1'b1;
        break;
      end
    end

    // Return the result to the port
    rsp_rdata[port]   <= aborted ? 32'd0 : prdata;
    rsp_slverr[port]  <= aborted ? 1'b0 : pslverr;
    rsp_aborted[port] <= aborted;
    psel              <= 1'b0;
    penable           <= 1'b0;
    in_access[port]   <= 1'b0;
    accesses++;
  endtask

  // Serve the ports in turn
  initial begin
    forever begin
      int port;
      port = -1;
      for (int step = 0; step < PORTS; step++) begin
        int candidate;
        candidate = (next_port + step) % PORTS;
        if (port < 0 && req[candidate] && !done[candidate]) begin
          port = candidate;
        end
      end
      if (port < 0) begin
        @(posedge pclk);
        continue;
      end
      next_port = (port + 1) % PORTS;
      transfer(port);
      done[port] <= 1'b1;
      @(posedge pclk);
      wait (!req[port]);
      done[port] <= 1'b0;
    end
  end

endmodule
