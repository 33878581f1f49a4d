// Frame hand-over from ingress: the descriptor to the sequencer, the features to post.
interface lntl_frame_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  frame_t desc;
  vec_t feat;  // band i in bits [8i+7:8i], stable while valid

  modport source(output valid, output desc, output feat, input ready);
  modport sink(input valid, input desc, output ready);
  modport data(input valid, input ready, input feat);
  modport monitor(input valid, input ready, input desc, input feat);
endinterface
