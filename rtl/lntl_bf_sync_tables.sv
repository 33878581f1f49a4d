// TX and RX timestamp tables of the BF sync unit, with the PREV and ECHO fields of the next header.
module lntl_bf_sync_tables
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,  // every entry and both header fields invalid

    // TX RECORD
    input logic  sent_i,
    input seq_t  sent_seq_i,
    input time_t sent_time_i,

    // RX RECORD
    // A record in the cycle of a clear is kept, because the packet is taken after the clear.
    input logic  record_i,
    input seq_t  record_seq_i,
    input time_t record_time_i,

    // LOOKUPS
    input  seq_t  prev_seq_i,
    input  seq_t  echo_seq_i,
    output logic  rx_hit_o,
    output time_t rx_time_o,
    output logic  tx_hit_o,
    output time_t tx_time_o,

    // HEADER FIELDS
    output logic  prev_valid_o,
    output seq_t  prev_seq_o,
    output time_t prev_tx_time_o,
    output logic  echo_valid_o,
    output seq_t  echo_seq_o,
    output time_t echo_rx_time_o
);

  typedef logic [StampIndexW-1:0] index_t;

  index_t sent_entry;
  index_t record_entry;
  index_t prev_entry;
  index_t echo_entry;

  assign sent_entry   = sent_seq_i[StampIndexW-1:0];
  assign record_entry = record_seq_i[StampIndexW-1:0];
  assign prev_entry   = prev_seq_i[StampIndexW-1:0];
  assign echo_entry   = echo_seq_i[StampIndexW-1:0];

  // TX TABLE
  logic [StampDepth-1:0] tx_valid_q;
  seq_t tx_seq_q[StampDepth];
  time_t tx_time_q[StampDepth];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      tx_valid_q <= '0;
    end else if (sent_i) begin
      tx_valid_q[sent_entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sent_i) begin
      tx_seq_q[sent_entry]  <= sent_seq_i;
      tx_time_q[sent_entry] <= sent_time_i;
    end
  end

  // RX TABLE
  // An entry that already holds the sequence number keeps its first time.
  logic [StampDepth-1:0] rx_valid_q;
  seq_t rx_seq_q[StampDepth];
  time_t rx_time_q[StampDepth];
  logic record_match;
  logic rx_write;

  assign record_match = rx_valid_q[record_entry] && rx_seq_q[record_entry] == record_seq_i;
  assign rx_write = record_i && (clear_i || !record_match);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_valid_q <= '0;
    end else begin
      if (clear_i) begin
        rx_valid_q <= '0;
      end
      if (rx_write) begin
        rx_valid_q[record_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_write) begin
      rx_seq_q[record_entry]  <= record_seq_i;
      rx_time_q[record_entry] <= record_time_i;
    end
  end

  // LOOKUPS
  assign rx_hit_o  = rx_valid_q[prev_entry] && rx_seq_q[prev_entry] == prev_seq_i;
  assign rx_time_o = rx_time_q[prev_entry];
  assign tx_hit_o  = tx_valid_q[echo_entry] && tx_seq_q[echo_entry] == echo_seq_i;
  assign tx_time_o = tx_time_q[echo_entry];

  // PREV FIELDS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      prev_valid_o <= 1'b0;
    end else if (sent_i) begin
      prev_valid_o <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sent_i) begin
      prev_seq_o <= sent_seq_i;
      prev_tx_time_o <= sent_time_i;
    end
  end

  // ECHO FIELDS
  // The newest accepted packet waits here and becomes the echo at the next record.
  logic  newest_valid_q;
  seq_t  newest_seq_q;
  time_t newest_time_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      newest_valid_q <= 1'b0;
      echo_valid_o   <= 1'b0;
    end else if (record_i) begin
      newest_valid_q <= 1'b1;
      echo_valid_o   <= newest_valid_q && !clear_i;
    end else if (clear_i) begin
      newest_valid_q <= 1'b0;
      echo_valid_o   <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_i) begin
      newest_seq_q <= record_seq_i;
      newest_time_q <= record_time_i;
      echo_seq_o <= newest_seq_q;
      echo_rx_time_o <= newest_time_q;
    end
  end

endmodule
