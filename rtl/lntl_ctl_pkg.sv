// Command types between the sequencer and post, and the sequencer's microprogram steps.
package lntl_ctl_pkg;

  import lntl_pkg::*;

  // POST COMMANDS
  typedef enum logic [2:0] {
    PostAct,
    PostDest,
    PostNorm,
    PostKvwr,
    PostMask
  } post_op_e;

  typedef enum logic [1:0] {
    VecF,
    VecH,
    VecO,
    VecU
  } act_vec_e;

  typedef enum logic [2:0] {
    DestXSet,
    DestXAdd,
    DestQ,
    DestK,
    DestV,
    DestU,
    DestZ
  } dest_e;

  localparam int unsigned RowW = 7;  // up to 128 rows
  localparam int unsigned FadeW = 4;
  localparam logic [FadeW-1:0] FadeFull = 4'd8;
  localparam int unsigned MaskCodeW = 4;  // mask codes -8..0

  typedef logic [RowW-1:0] row_t;
  typedef logic signed [MaskCodeW-1:0] mask_code_t;

  typedef struct packed {
    post_op_e op;
    act_vec_e vec;  // act
    row_t last_row;  // act: rows minus one
    dest_e dest;  // dest
    logic [1:0] layer;  // kvwr
    logic fallback;  // mask
    logic [FadeW-1:0] fade;  // mask: network frame index after bypass, 8 and up is full
  } post_cmd_t;

  // vector completions, also the sequencer's ready flags
  typedef struct packed {
    logic x;
    logic h;
    logic q;
    logic k;
    logic v;
    logic o;
    logic u;
    logic z;
    logic kvwr;
    logic mask;
  } post_done_t;

  // MICROPROGRAM
  typedef enum logic [2:0] {
    StepKvBegin,
    StepWgt,
    StepMac,
    StepPost,
    StepKvPass,
    StepEnd
  } step_unit_e;

  typedef enum logic [3:0] {
    WaitNone,
    WaitX,
    WaitH,
    WaitQ,
    WaitKv,
    WaitO,
    WaitU,
    WaitZ,
    WaitKvwr,
    WaitMask
  } wait_e;

  typedef struct packed {
    step_unit_e unit;
    wait_e wait_on;
    logic in_layer;  // line is an offset from the layer base
    wgt_line_t line;
    logic [8:0] count;
    wdest_e wdest;
    mac_cmd_t mac;
    post_cmd_t post;
    logic layer_end;  // loops back to the layer start until the last layer
  } step_t;

  localparam int unsigned PcW = 6;

  typedef logic [PcW-1:0] pc_t;

  localparam pc_t PcBegin = 6'd0;
  localparam pc_t PcFallback = 6'd1;
  localparam pc_t PcNetwork = 6'd3;
  localparam pc_t PcLayer = 6'd7;

endpackage
