// Load and error control between the sequencer and the weight store.
interface lntl_wctl_if;
  logic load_start;  // pulse from seq, between frames
  logic weights_valid;  // last load completed with a matching CRC
  logic load_done;  // pulse
  logic load_ok;  // with load_done
  logic stream_ue;  // pulse, uncorrectable word in a weight stream
  logic scrub_ue;  // pulse, uncorrectable word found by the scrubber

  modport seq(output load_start, input weights_valid, input load_done, input load_ok, input stream_ue, input scrub_ue);
  modport wmem(input load_start, output weights_valid, output load_done, output load_ok, output stream_ue, output scrub_ue);
  modport monitor(input load_start, input weights_valid, input load_done, input load_ok, input stream_ue, input scrub_ue);
endinterface
