// wr_trk_combine with busy left open

module wr_trk_combine_open
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           entry_valid,
    input  combine_entry_t                 entry,
    output logic                           entry_ready,
    input  logic                           read_enable,
    input  logic           [CHANNEL_W-1:0] read_channel,
    output weights_t                       read_word,
    output logic                           cover_both_weighted,
    output logic                           cover_switch,
    output logic                           cover_absent,
    output logic                           cover_below_minimum
);

  // Leave busy open, as the tracker does
  wr_trk_combine u_combine (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_valid        (entry_valid),
      .entry              (entry),
      .entry_ready        (entry_ready),
      .read_enable        (read_enable),
      .read_channel       (read_channel),
      .read_word          (read_word),
      .busy               (),
      .cover_both_weighted(cover_both_weighted),
      .cover_switch       (cover_switch),
      .cover_absent       (cover_absent),
      .cover_below_minimum(cover_below_minimum)
  );

endmodule
