// Constant tables of the LNS8 rules and the SECDED code, written by dv/model/gen_tables.py; do not edit.
package lntl_tab_pkg;

  // 2^(f/8), 16 fraction bits
  localparam logic [16:0] EXP_TABLE [8] = '{
    17'd65536,
    17'd71468,
    17'd77936,
    17'd84990,
    17'd92682,
    17'd101070,
    17'd110218,
    17'd120194
  };

  // 2^((k+0.5)/8), fraction bits only
  localparam logic [15:0] ROUND_TABLE [8] = '{
    16'd2902,
    16'd9096,
    16'd15850,
    16'd23216,
    16'd31249,
    16'd40009,
    16'd49562,
    16'd59979
  };

  // sigmoid code steps on the logit, 16 fraction bits
  localparam logic signed [31:0] SIGMOID_TABLE [8] = '{
    32'sd5807,
    32'sd18310,
    32'sd32342,
    32'sd48537,
    32'sd68010,
    32'sd93023,
    32'sd129421,
    32'sd204300
  };

  // SECDED check bit rows over the data bits
  localparam logic [63:0] SECDED_ROWS [8] = '{
    64'd16070007132869700791,
    64'd17224092265527530843,
    64'd17802880170850556525,
    64'd8872392266414089102,
    64'd13637495625167602672,
    64'd4504690376192293888,
    64'd13905989783771938816,
    64'd72057559678189568
  };

  // SECDED syndrome of each data bit
  localparam logic [7:0] SECDED_COLUMNS [64] = '{
    8'd7,
    8'd11,
    8'd13,
    8'd14,
    8'd19,
    8'd21,
    8'd22,
    8'd25,
    8'd26,
    8'd28,
    8'd35,
    8'd37,
    8'd38,
    8'd41,
    8'd42,
    8'd44,
    8'd49,
    8'd50,
    8'd52,
    8'd56,
    8'd67,
    8'd69,
    8'd70,
    8'd73,
    8'd74,
    8'd76,
    8'd81,
    8'd82,
    8'd84,
    8'd88,
    8'd97,
    8'd98,
    8'd100,
    8'd104,
    8'd112,
    8'd131,
    8'd133,
    8'd134,
    8'd137,
    8'd138,
    8'd140,
    8'd145,
    8'd146,
    8'd148,
    8'd152,
    8'd161,
    8'd162,
    8'd164,
    8'd168,
    8'd176,
    8'd193,
    8'd194,
    8'd196,
    8'd200,
    8'd208,
    8'd224,
    8'd31,
    8'd47,
    8'd55,
    8'd59,
    8'd61,
    8'd62,
    8'd79,
    8'd87
  };

endpackage
