// Top-level testbench package

package tb_pkg;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_CONFIG = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_LOST_CAUSE = 12'h010;
  localparam logic [11:0] REG_QUEUE_DEPTH = 12'h014;
  localparam logic [11:0] REG_COMMIT_ROUND = 12'h018;
  localparam logic [11:0] REG_FINAL_OUTCOME = 12'h01C;
  localparam logic [11:0] REG_ROUND_PERIOD = 12'h020;
  localparam logic [11:0] REG_WINDOW_BUDGET = 12'h030;
  localparam logic [11:0] REG_STALL_DEPTH = 12'h03C;
  localparam logic [11:0] REG_THROTTLE_1 = 12'h044;
  localparam logic [11:0] REG_THROTTLE_4 = 12'h050;
  localparam logic [11:0] REG_GRANT_SPACING_1 = 12'h054;
  localparam logic [11:0] REG_DECODE_TIME = 12'h068;
  localparam logic [11:0] REG_TABLE_STATUS = 12'h06C;
  localparam logic [11:0] REG_FRAMES_OK = 12'h080;
  localparam logic [11:0] REG_WINDOWS = 12'h0A0;
  localparam logic [11:0] REG_GRANTS = 12'h0A4;
  localparam logic [11:0] REG_FF_REQUESTS = 12'h0AC;
  localparam logic [11:0] REG_MARK_OVERFLOWS = 12'h0B0;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h0C0;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h0C4;
  localparam logic [11:0] REG_TABLE_X = 12'h100;
  localparam logic [11:0] REG_TABLE_Z = 12'h140;
  localparam logic [11:0] REG_TABLE_TIME = 12'h180;
  localparam logic [11:0] REG_TABLE_CORR = 12'h1BC;
  localparam logic [31:0] ID_VALUE = 32'h414D_4251;

  // Calibration table words: 16 X, 16 Z and 15 time words of eight weights each, then
  // TABLE_CORR with W_c of each graph
  localparam int TABLE_WORDS = 48;
  localparam int TABLE_CORR_WORD = 47;
  localparam logic [31:0] TABLE_RESET_WORD = 32'h2222_2222;
  localparam logic [31:0] TABLE_CORR_RESET = 32'h0000_0011;
  localparam logic [31:0] TABLE_LAST_DATA_MASK = 32'h0000_000F;
  localparam logic [31:0] TABLE_CORR_MASK = 32'h0000_00FF;

  // Register fields
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_CLEAR_COUNTERS = 1;
  localparam int CTRL_APPLY = 2;
  localparam int CONFIG_CORRELATE = 5;
  localparam int TABLE_PENDING = 8;
  localparam int STATUS_ENABLED = 0;
  localparam int STATUS_INITIALIZING = 1;
  localparam int STATUS_RUNNING = 2;
  localparam int STATUS_DONE = 3;
  localparam int STATUS_PATCH_LOST = 4;

  // Reset values of the writable registers and of the idle status
  localparam int RESET_VALUES = 25;
  localparam logic [11:0] RESET_ADDR[RESET_VALUES] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040,
      12'h044,
      12'h048,
      12'h04C,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h064
  };
  localparam logic [31:0] RESET_DATA[RESET_VALUES] = '{
      32'h414D_4251,
      32'd0,
      32'h0000_000B,
      32'd0,
      32'd0,
      32'hFFFF_FFFF,
      32'd0,
      32'd80,
      32'd240,
      32'd80000,
      32'd8,
      32'd12000,
      32'd1408,
      32'd128,
      32'h00A0_00E0,
      32'd8000,
      32'h0030_0040,
      32'h0050_0060,
      32'h0070_0080,
      32'h0090_00A0,
      32'd80,
      32'd160,
      32'd320,
      32'd640,
      32'h0003_0050
  };

  // Trace kinds
  localparam logic [1:0] KIND_SPACE = 2'd0;
  localparam logic [1:0] KIND_TIME = 2'd1;
  localparam logic [1:0] KIND_MARKER = 2'd2;

  // Stall reasons
  localparam logic [2:0] REASON_NONE = 3'd0;
  localparam logic [2:0] REASON_LOST = 3'd1;
  localparam logic [2:0] REASON_DISABLED = 3'd2;
  localparam logic [2:0] REASON_NO_LINK = 3'd4;
  localparam logic [2:0] REASON_DEPTH = 3'd5;
  localparam logic [2:0] REASON_TIME = 3'd6;

  // Feed-forward status
  localparam logic [1:0] FF_OK = 2'd0;
  localparam logic [1:0] FF_LOST = 2'd1;

  // APB start modes
  localparam logic [1:0] START_NOW = 2'd0;
  localparam logic [1:0] START_AFTER_CORE_RESET = 2'd1;
  localparam logic [1:0] START_AFTER_APB_RESET = 2'd2;

  typedef logic [40:0] trace_key_t;

  int unsigned error_count = 0;
  int unsigned error_limit = 200;

  // Report a failed check
  function automatic void error(string where, string text);
    error_count++;
    if (error_count <= error_limit) begin
      $display("ERROR %s: %s", where, text);
    end else if (error_count == error_limit + 1) begin
      $display("ERROR %s: further errors are not printed", where);
    end
  endfunction

  function automatic trace_key_t trace_key(logic [1:0] kind, logic [31:0] round, logic [6:0] index);
    return {kind, round, index};
  endfunction

  // Address, implemented bits and reset value of table word k in the order X, Z, time, W_c
  function automatic logic [11:0] table_address(int k);
    if (k < 16) return REG_TABLE_X + 12'(4 * k);
    if (k < 32) return REG_TABLE_Z + 12'(4 * (k - 16));
    if (k == TABLE_CORR_WORD) return REG_TABLE_CORR;
    return REG_TABLE_TIME + 12'(4 * (k - 32));
  endfunction

  function automatic logic [31:0] table_mask(int k);
    if (k == TABLE_CORR_WORD) return TABLE_CORR_MASK;
    return (k == 15 || k == 31) ? TABLE_LAST_DATA_MASK : 32'hFFFF_FFFF;
  endfunction

  function automatic logic [31:0] table_reset_word(int k);
    return (k == TABLE_CORR_WORD) ? TABLE_CORR_RESET : TABLE_RESET_WORD & table_mask(k);
  endfunction

  function automatic string kind_name(logic [1:0] kind);
    case (kind)
      KIND_SPACE:  return "SPACE";
      KIND_TIME:   return "TIME";
      KIND_MARKER: return "MARKER";
      default:     return "KIND3";
    endcase
  endfunction

  function automatic string key_text(trace_key_t key);
    return $sformatf("%s round %0d index %0d", kind_name(key[40:39]), key[38:7], key[6:0]);
  endfunction

endpackage
