// Frame microprogram of the sequencer, one command per step.
module lntl_seq_prog
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
(
    input  pc_t   pc_i,
    output step_t step_o
);

  localparam row_t Rows64 = row_t'(NetDim - 1);
  localparam row_t Rows128 = row_t'(FfnDim - 1);
  localparam logic [8:0] MatCount = 9'(MatLines);
  localparam logic [8:0] FfnCount = 9'(FfnLines);
  localparam logic [8:0] GainCount = 9'(GainLines);

  // STEP BUILDERS
  function automatic step_t blank(step_unit_e unit, wait_e wait_on);
    step_t step;
    step = '0;
    step.unit = unit;
    step.wait_on = wait_on;
    return step;
  endfunction

  function automatic step_t weights(wgt_line_t line, logic in_layer, logic [8:0] count,
                                    wdest_e dest);
    step_t step;
    step = blank(StepWgt, WaitNone);
    step.line = line;
    step.in_layer = in_layer;
    step.count = count;
    step.wdest = dest;
    return step;
  endfunction

  function automatic step_t mac_proj();
    step_t step;
    step = blank(StepMac, WaitNone);
    step.mac.mode = MacProj;
    return step;
  endfunction

  function automatic step_t mac_score(logic [1:0] head, wait_e wait_on);
    step_t step;
    step = blank(StepMac, wait_on);
    step.mac.mode = MacScore;
    step.mac.head = head;
    return step;
  endfunction

  function automatic step_t post_act(act_vec_e vec, row_t last_row, wait_e wait_on);
    step_t step;
    step = blank(StepPost, wait_on);
    step.post.op = PostAct;
    step.post.vec = vec;
    step.post.last_row = last_row;
    return step;
  endfunction

  function automatic step_t post_dest(dest_e dest);
    step_t step;
    step = blank(StepPost, WaitNone);
    step.post.op = PostDest;
    step.post.dest = dest;
    return step;
  endfunction

  function automatic step_t post_op(post_op_e op, wait_e wait_on);
    step_t step;
    step = blank(StepPost, wait_on);
    step.post.op = op;
    return step;
  endfunction

  function automatic step_t post_mask(logic fallback, wait_e wait_on);
    step_t step;
    step = post_op(PostMask, wait_on);
    step.post.fallback = fallback;
    return step;
  endfunction

  function automatic step_t layer_end(step_t step);
    step_t result;
    result = step;
    result.layer_end = 1'b1;
    return result;
  endfunction

  // PROGRAM
  always_comb begin
    unique case (pc_i)
      // frame start, fallback and abort tail
      6'd0: step_o = blank(StepKvBegin, WaitNone);
      6'd1: step_o = post_mask(1'b1, WaitNone);
      6'd2: step_o = blank(StepEnd, WaitMask);

      // embed
      6'd3: step_o = weights(wgt_line_t'(WinLine), 1'b0, MatCount, WdestMac);
      6'd4: step_o = mac_proj();
      6'd5: step_o = post_dest(DestXSet);
      6'd6: step_o = post_act(VecF, Rows64, WaitNone);

      // layer: norm, then Q, K and V back to back
      6'd7:  step_o = weights(wgt_line_t'(OffG1), 1'b1, GainCount, WdestPost);
      6'd8:  step_o = post_op(PostNorm, WaitX);
      6'd9:  step_o = weights(wgt_line_t'(OffWq), 1'b1, MatCount, WdestMac);
      6'd10: step_o = mac_proj();
      6'd11: step_o = post_dest(DestQ);
      6'd12: step_o = post_act(VecH, Rows64, WaitH);
      6'd13: step_o = weights(wgt_line_t'(OffWk), 1'b1, MatCount, WdestMac);
      6'd14: step_o = mac_proj();
      6'd15: step_o = post_dest(DestK);
      6'd16: step_o = post_act(VecH, Rows64, WaitH);
      6'd17: step_o = weights(wgt_line_t'(OffWv), 1'b1, MatCount, WdestMac);
      6'd18: step_o = mac_proj();
      6'd19: step_o = post_dest(DestV);
      6'd20: step_o = post_act(VecH, Rows64, WaitH);

      // layer: attention over the window, four heads back to back
      6'd21: step_o = post_op(PostKvwr, WaitKv);
      6'd22: step_o = blank(StepKvPass, WaitKvwr);
      6'd23: step_o = mac_score(2'd0, WaitQ);
      6'd24: step_o = mac_score(2'd1, WaitNone);
      6'd25: step_o = mac_score(2'd2, WaitNone);
      6'd26: step_o = mac_score(2'd3, WaitNone);

      // layer: output projection and residual
      6'd27: step_o = weights(wgt_line_t'(OffWo), 1'b1, MatCount, WdestMac);
      6'd28: step_o = mac_proj();
      6'd29: step_o = post_dest(DestXAdd);
      6'd30: step_o = post_act(VecO, Rows64, WaitO);

      // layer: feed-forward and residual
      6'd31: step_o = weights(wgt_line_t'(OffG2), 1'b1, GainCount, WdestPost);
      6'd32: step_o = post_op(PostNorm, WaitX);
      6'd33: step_o = weights(wgt_line_t'(OffW1), 1'b1, FfnCount, WdestMac);
      6'd34: step_o = mac_proj();
      6'd35: step_o = post_dest(DestU);
      6'd36: step_o = post_act(VecH, Rows128, WaitH);
      6'd37: step_o = weights(wgt_line_t'(OffW2), 1'b1, FfnCount, WdestMac);
      6'd38: step_o = mac_proj();
      6'd39: step_o = post_dest(DestXAdd);
      6'd40: step_o = layer_end(post_act(VecU, Rows64, WaitU));

      // head and frame end
      6'd41:   step_o = weights(wgt_line_t'(GfLine), 1'b0, GainCount, WdestPost);
      6'd42:   step_o = post_op(PostNorm, WaitX);
      6'd43:   step_o = weights(wgt_line_t'(WoutLine), 1'b0, MatCount, WdestMac);
      6'd44:   step_o = mac_proj();
      6'd45:   step_o = post_dest(DestZ);
      6'd46:   step_o = post_act(VecH, Rows64, WaitH);
      6'd47:   step_o = post_mask(1'b0, WaitZ);
      6'd48:   step_o = blank(StepEnd, WaitMask);
      default: step_o = blank(StepEnd, WaitMask);
    endcase
  end

endmodule
