// Shared types, sizes and LNS8 rules of the Lintel-ATTN engine.
package lntl_pkg;

  import lntl_tab_pkg::*;

  // NETWORK SIZES
  localparam int unsigned NetDim = 64;
  localparam int unsigned Heads = 4;
  localparam int unsigned HeadDim = 16;
  localparam int unsigned FfnDim = 128;
  localparam int unsigned Layers = 4;
  localparam int unsigned Lanes = 16;
  localparam int unsigned NetIndexW = 6;  // row or band of a NetDim vector

  // LNS8 FORMAT
  localparam int unsigned CodeW = 8;
  localparam int unsigned ExpW = 7;
  localparam int signed ExpZero = -64;
  localparam int signed ExpSat = 63;
  localparam logic [CodeW-1:0] CodeZero = 8'h40;
  localparam logic [CodeW-1:0] CodeUnity = 8'h00;
  localparam int unsigned FracBits = 16;
  localparam int unsigned AccW = 32;
  localparam int unsigned WideExpW = 10;  // signed eighths, covers -256..255
  localparam int unsigned ScoreShift = 18;
  localparam int signed MaskFloor = -8;

  typedef logic [CodeW-1:0] lns8_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [WideExpW-1:0] wide_exp_t;

  // STREAM WIDTHS
  localparam int unsigned SliceW = Lanes * CodeW;  // 128
  localparam int unsigned VecW = NetDim * CodeW;  // 512
  localparam int unsigned FrameBeats = 4;

  typedef logic [SliceW-1:0] slice_t;
  typedef logic [VecW-1:0] vec_t;

  // MEMORY GEOMETRY
  localparam int unsigned LineW = 256;
  localparam int unsigned CheckW = 32;
  localparam int unsigned EccLineW = LineW + CheckW;
  localparam int unsigned WordW = 64;
  localparam int unsigned WordCheckW = 8;
  localparam int unsigned WordsPerLine = 4;
  localparam int unsigned BankDepth = 256;
  localparam int unsigned BankAddrW = 8;

  localparam int unsigned WgtLines = 4480;
  localparam int unsigned WgtImageLines = 4370;
  localparam int unsigned WgtImageBytes = 139840;
  localparam int unsigned WgtBanks = 18;
  localparam int unsigned WgtLineW = 13;

  localparam int unsigned KvPages = 40;
  localparam int unsigned KvPageW = 6;
  localparam int unsigned KvBanks = 5;
  localparam int unsigned PagesPerBank = 8;
  localparam int unsigned PageLines = 32;  // per half (K or V)
  localparam int unsigned PageLineW = 5;
  localparam int unsigned PageSlots = 16;
  localparam int unsigned SlotW = 4;
  localparam int unsigned WindowPages = 8;  // open page and seven before it
  localparam int unsigned SeqW = 16;
  localparam int unsigned DeadlineW = 20;

  typedef logic [EccLineW-1:0] ecc_line_t;
  typedef logic [WgtLineW-1:0] wgt_line_t;
  typedef logic [KvPageW-1:0] page_t;
  typedef logic [SeqW-1:0] seq_t;

  // BUS PORTS
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiSizeW = 3;
  localparam int unsigned AxiBurstW = 2;
  localparam int unsigned AxiCacheW = 4;
  localparam int unsigned AxiProtW = 3;
  localparam int unsigned AxiRespW = 2;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = 4;
  localparam int unsigned ApbProtW = 3;

  // WEIGHT IMAGE LAYOUT (line numbers)
  localparam int unsigned MatLines = 128;  // 64x64 bytes
  localparam int unsigned FfnLines = 256;  // 128x64 or 64x128 bytes
  localparam int unsigned GainLines = 2;
  localparam int unsigned LayerLines = 2 * GainLines + 4 * MatLines + 2 * FfnLines;  // 1028
  localparam int unsigned WinLine = 0;
  localparam int unsigned LayerBase = MatLines;
  localparam int unsigned OffG1 = 0;
  localparam int unsigned OffWq = OffG1 + GainLines;
  localparam int unsigned OffWk = OffWq + MatLines;
  localparam int unsigned OffWv = OffWk + MatLines;
  localparam int unsigned OffWo = OffWv + MatLines;
  localparam int unsigned OffG2 = OffWo + MatLines;
  localparam int unsigned OffW1 = OffG2 + GainLines;
  localparam int unsigned OffW2 = OffW1 + FfnLines;
  localparam int unsigned GfLine = LayerBase + Layers * LayerLines;  // 4240
  localparam int unsigned WoutLine = GfLine + GainLines;  // 4242

  // KV STREAM TAGS
  typedef struct packed {
    logic [1:0] head;
    logic [SlotW-1:0] slot;
    logic ok;  // slot valid and its words decoded
    logic own;  // the frame's own slot
    logic block_last;  // last half-line of a page block
    logic pass_last;  // last half-line of the head's pass
  } kv_meta_t;

  // MAC
  typedef enum logic [0:0] {
    MacProj,
    MacScore
  } mac_mode_e;

  typedef struct packed {
    mac_mode_e  mode;
    logic [1:0] head;
  } mac_cmd_t;

  // WEIGHT STREAM
  typedef enum logic [0:0] {
    WdestMac,
    WdestPost
  } wdest_e;

  typedef struct packed {
    wgt_line_t line;
    logic [8:0] count;  // lines, 1 to 256
    wdest_e dest;
  } wcmd_t;

  // KV PAGE COMMANDS
  typedef enum logic [1:0] {
    KvBegin,
    KvPass,
    KvCommit,
    KvSkip
  } kv_op_e;

  typedef struct packed {
    kv_op_e op;
    seq_t seq;  // begin
    logic flush;  // begin
    logic [1:0] layer;  // pass
  } kv_cmd_t;

  // FRAME DESCRIPTOR
  typedef struct packed {
    seq_t seq;
    logic flush;  // flush the cache at this frame's begin
  } frame_t;

  // ERROR EVENTS
  typedef enum logic [3:0] {
    EvKvCe,
    EvKvUe,
    EvKvRetire,
    EvKvWbDrop,
    EvWCe,
    EvWUe,
    EvWScrubUe,
    EvWWbDrop,
    EvCrcFail,
    EvAxiErr,
    EvStrayR,
    EvDeadline,
    EvSeqGap,
    EvSeqFlush,
    EvSeqBack,
    EvFrameBad
  } event_e;

  localparam int unsigned Events = 16;
  localparam int unsigned LogDropW = 3;  // all seven weight store kinds lost in one cycle

  typedef struct packed {
    event_e kind;
    logic [1:0] layer;
    logic [12:0] where;  // KV: {page, line}; weights: line
    logic [1:0] word;
    seq_t seq;
  } err_rec_t;

  // LNS8 RULES
  function automatic logic is_zero(lns8_t code);
    return code[ExpW-1:0] == ExpW'(ExpZero);
  endfunction

  function automatic logic signed [ExpW:0] code_exp(lns8_t code);
    return {code[ExpW-1], code[ExpW-1:0]};
  endfunction

  // exponent sum to LNS8: above 63 saturates, below -63 is zero
  function automatic lns8_t saturate(logic sign, wide_exp_t exp);
    if (exp > wide_exp_t'(ExpSat)) begin
      return {sign, 7'sd63};
    end
    if (exp < wide_exp_t'(-ExpSat)) begin
      return CodeZero;
    end
    return {sign, exp[ExpW-1:0]};
  endfunction

  function automatic lns8_t mul(lns8_t a, lns8_t b);
    wide_exp_t sum;
    if (is_zero(a) || is_zero(b)) begin
      return CodeZero;
    end
    sum = wide_exp_t'(code_exp(a)) + wide_exp_t'(code_exp(b));
    return saturate(a[CodeW-1] ^ b[CodeW-1], sum);
  endfunction

  // product exponent (-63..63) to signed linear, 16 fraction bits
  function automatic acc_t exp_to_lin(logic sign, logic signed [ExpW-1:0] exp);
    logic [AccW-1:0] mag;
    logic signed [4:0] whole;
    logic [4:0] drop;
    whole = {exp[ExpW-1], exp[ExpW-1:3]};
    drop  = 5'(-whole);
    if (!whole[4]) begin
      mag = AccW'(EXP_TABLE[exp[2:0]]) << whole[3:0];
    end else begin
      mag = AccW'(EXP_TABLE[exp[2:0]]) >> drop;
    end
    return sign ? -acc_t'(mag) : acc_t'(mag);
  endfunction

  function automatic acc_t lin(lns8_t code);
    if (is_zero(code)) begin
      return '0;
    end
    return exp_to_lin(code[CodeW-1], code[ExpW-1:0]);
  endfunction

  // rounding step of the leading-one conversion: 16 bits below the leading one
  function automatic logic [3:0] round_frac(logic [15:0] mant);
    logic [3:0] count;
    count = '0;
    for (int k = 0; k < 8; k++) begin
      count += 4'(mant >= ROUND_TABLE[k]);
    end
    return count;
  endfunction

endpackage
