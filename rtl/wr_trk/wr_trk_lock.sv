// Tracker lock detector

module wr_trk_lock
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic                     symbol_end,
    input  logic                     tracking,
    input  logic        [       3:0] lock_windows,
    input  logic        [NORM_W-1:0] abs_norm_i,
    input  logic        [NORM_W-1:0] abs_norm_q,
    input  symbol_ctx_t              s9_ctx,
    output symbol_ctx_t              s9_ctx_next,
    output logic                     s9_loss_of_lock
);

  logic       s9_lock_good;
  logic [3:0] s9_fail_next;

  // Compare the in-phase and quadrature sums over each window
  always_comb begin
    s9_ctx_next     = s9_ctx;
    s9_lock_good    = 1'b0;
    s9_fail_next    = s9_ctx.fail_count;
    s9_loss_of_lock = 1'b0;

    if (symbol_end) begin
      s9_ctx_next.lock_sum = s9_ctx.lock_sum + LOCK_W'(abs_norm_i) - LOCK_W'(abs_norm_q);
      s9_ctx_next.mag_sum = s9_ctx.mag_sum + LOCK_W'(abs_norm_i) + LOCK_W'(abs_norm_q);
      s9_ctx_next.lock_count = s9_ctx.lock_count + 1'b1;
      if (s9_ctx.lock_count == 5'(LOCK_WINDOW - 1)) begin
        s9_lock_good = ((LOCK_W + 2)'(s9_ctx_next.lock_sum) <<< 2) >
            $signed({2'b00, s9_ctx_next.mag_sum});
        s9_ctx_next.locked = s9_lock_good;

        // Count failed windows and report the loss of lock once
        if (tracking) begin
          s9_fail_next = s9_lock_good ? '0 :
              ((s9_ctx.fail_count == 4'd15) ? 4'd15 : s9_ctx.fail_count + 1'b1);
          s9_ctx_next.fail_count = s9_fail_next;
          if (!s9_lock_good && (lock_windows != '0) &&
              (s9_fail_next >= lock_windows) && !s9_ctx.lol_sent) begin
            s9_loss_of_lock      = 1'b1;
            s9_ctx_next.lol_sent = 1'b1;
          end
        end
        s9_ctx_next.lock_count = '0;
        s9_ctx_next.lock_sum   = '0;
        s9_ctx_next.mag_sum    = '0;
      end
    end
  end

endmodule
