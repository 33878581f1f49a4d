// Sizes, block records and stage tags shared by the units of the softmax.
package lntl_smax_pkg;

  localparam int unsigned Entries = 34;  // two blocks of 17
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned UsedW = $clog2(Entries + 1);
  localparam int unsigned Records = Entries;  // a block holds an entry until its record is free
  localparam int unsigned RecordW = $clog2(Records);
  localparam int unsigned PeakW = 15;  // ceil(score / 2^18), -8192..8192
  localparam int unsigned ShiftW = 5;
  localparam int unsigned MagW = 24;
  localparam int unsigned WeightExpW = 19;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned HeadW = 2;

  typedef logic signed [PeakW-1:0] peak_t;

  typedef struct packed {
    peak_t peak;  // running maximum after this block
    logic peak_valid;  // some key of the head decoded so far
    logic [ShiftW-1:0] shift;  // rescale of the sums before this block
    logic head_first;  // the block opens a head
  } record_t;

  typedef struct packed {
    logic valid;
    logic block_first;
    logic block_last;
    logic head_first;
    logic [ShiftW-1:0] shift;
    logic last;  // closes the head
    logic [HeadW-1:0] head;
  } step_t;

endpackage
