// Tracker symbol accumulation

module wr_trk_accum
  import wr_pkg::*;
  import wr_trk_pkg::*;
(
    input  logic signed [ROTATED_W-1:0] rotated_i,
    input  logic signed [ROTATED_W-1:0] rotated_q,
    input  symbol_ctx_t                 s4_symbol,
    output symbol_ctx_t                 s4_ctx,
    output work_t                       s4_work,
    output logic        [    AMP_W-1:0] s4_amp_use
);

  logic                       s4_dump;
  logic                       s4_boundary_done;
  logic signed [PROMPT_W-1:0] s4_prompt_i;
  logic signed [PROMPT_W-1:0] s4_prompt_q;
  logic        [   AMP_W-1:0] s4_abs_i;
  logic        [   AMP_W-1:0] s4_abs_q;

  // Add the sample to the prompt, early and late sums
  always_comb begin
    s4_ctx = s4_symbol;

    s4_prompt_i = s4_ctx.prompt_i + PROMPT_W'(rotated_i);
    s4_prompt_q = s4_ctx.prompt_q + PROMPT_W'(rotated_q);
    s4_dump = (s4_ctx.count == s4_ctx.last);
    s4_boundary_done = (s4_ctx.count == COUNT_W'(2));
    s4_abs_i = AMP_W'(s4_prompt_i < 0 ? -s4_prompt_i : s4_prompt_i);
    s4_abs_q = AMP_W'(s4_prompt_q < 0 ? -s4_prompt_q : s4_prompt_q);

    s4_work.process = s4_dump && !s4_ctx.partial;
    s4_work.prompt_i = s4_prompt_i;
    s4_work.prompt_q = s4_prompt_q;
    s4_work.abs_i = s4_abs_i;
    s4_work.magnitude      = (s4_abs_i > s4_abs_q) ? s4_abs_i + (s4_abs_q >> 1) :
        s4_abs_q + (s4_abs_i >> 1);
    s4_amp_use = s4_ctx.amp_valid ? s4_ctx.amp : s4_work.magnitude;
    s4_work.boundary_valid = s4_ctx.boundary_valid;
    s4_work.boundary = s4_ctx.boundary;

    // Sum the symbol's last two samples (early) and the next symbol's first two (late)
    if (s4_ctx.count == s4_ctx.last - 1'b1) begin
      s4_ctx.early = EDGE_W'(rotated_i);
    end else if (s4_dump) begin
      s4_ctx.early = s4_ctx.early + EDGE_W'(rotated_i);
    end
    if (s4_ctx.count == '0) begin
      s4_ctx.late = EDGE_W'(rotated_i);
    end else if (s4_ctx.count == COUNT_W'(1)) begin
      s4_ctx.late = s4_ctx.late + EDGE_W'(rotated_i);
    end

    // Add them one sample later, which keeps a second adder out of this stage
    if (s4_boundary_done) begin
      s4_ctx.boundary       = s4_ctx.early + s4_ctx.late;
      s4_ctx.boundary_valid = 1'b1;
    end else if (s4_work.process) begin
      s4_ctx.boundary_valid = 1'b0;
    end

    if (s4_dump) begin
      s4_ctx.prompt_i = '0;
      s4_ctx.prompt_q = '0;
      s4_ctx.partial  = 1'b0;
      s4_ctx.count    = '0;
    end else begin
      s4_ctx.prompt_i = s4_prompt_i;
      s4_ctx.prompt_q = s4_prompt_q;
      s4_ctx.count    = s4_ctx.count + 1'b1;
    end
    s4_ctx.sample_index = s4_ctx.sample_index + 1'b1;
  end

endmodule
