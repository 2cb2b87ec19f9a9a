// In-place radix-2 FFT engine with post pass

module wr_fft_engine
  import wr_pkg::*;
  import wr_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job from the table
    output logic     job_ready,
    input  logic     job_valid,
    input  fft_job_t job,

    // Ring reads
    output logic                   rd_en,
    output logic [  CHANNEL_W-1:0] rd_channel,
    output logic [RING_ADDR_W-1:0] rd_word,
    input  logic                   rd_valid,
    input  logic [           31:0] rd_data,

    // Post-pass result
    output logic         summary_valid,
    input  logic         summary_ready,
    output fft_summary_t summary,
    output logic         busy
);

  localparam int unsigned LOAD_W = FFT_MAX_LOG2 - 2;
  localparam int unsigned HALF_W = FFT_MAX_LOG2 - 1;
  localparam int unsigned STAGE_W = FFT_LOG2_W;
  localparam int unsigned POST_DEPTH = 5;
  localparam int unsigned WRITE_DEPTH = 5;
  localparam logic [RING_ADDR_W-1:0] LAST_WORD = RING_ADDR_W'(RING_WORDS - 1);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_LOAD,
    PH_STAGE,
    PH_POST,
    PH_FIXUP,
    PH_DONE
  } phase_e;

  phase_e                    phase;
  fft_job_t                  current;
  logic     [   POINT_W-1:0] last_point;
  logic     [    HALF_W-1:0] last_butterfly;
  logic     [    LOAD_W-1:0] last_load;
  logic     [    LOAD_W-1:0] first_half_words;
  logic     [   SCALE_W-1:0] scale_low;
  logic     [FFT_LOG2_W-1:0] points_log2;

  assign points_log2 = current.payload.log2_points;
  assign last_point = POINT_W'((12'd1 << points_log2) - 12'd1);
  assign last_butterfly = HALF_W'(last_point >> 1);
  assign last_load = LOAD_W'(last_point >> 2);
  assign first_half_words = LOAD_W'((12'd1 << points_log2) >> 3);
  assign scale_low        = (current.payload.scale_first < current.payload.scale_second) ?
                            current.payload.scale_first : current.payload.scale_second;

  function automatic logic parity(input logic [POINT_W-1:0] point);
    parity = ^point;
  endfunction

  // Bank ports
  logic                       a_en   [2];
  logic                       a_we   [2];
  logic     [BANK_ADDR_W-1:0] a_addr [2];
  complex_t                   a_wdata[2];
  complex_t                   a_rdata[2];
  logic                       b_en   [2];
  logic                       b_we   [2];
  logic     [BANK_ADDR_W-1:0] b_addr [2];
  complex_t                   b_wdata[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    // Port B only writes
    /* verilator lint_off UNUSEDSIGNAL */
    complex_t unused_b_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    wr_ram_2p #(
        .WIDTH(2 * DATA_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk    (clk),
        .a_en   (a_en[bank]),
        .a_we   (a_we[bank]),
        .a_addr (a_addr[bank]),
        .a_wdata(a_wdata[bank]),
        .a_wmask('1),
        .a_rdata(a_rdata[bank]),
        .b_en   (b_en[bank]),
        .b_we   (b_we[bank]),
        .b_addr (b_addr[bank]),
        .b_wdata(b_wdata[bank]),
        .b_wmask('1),
        .b_rdata(unused_b_rdata)
    );
  end

  // Load counters
  logic [     LOAD_W-1:0] read_count;
  logic [     LOAD_W-1:0] load_count;
  logic                   load_last;
  logic [RING_ADDR_W-1:0] start_word;
  logic [RING_ADDR_W-1:0] job_span;

  // First word of the window, modulo the ring
  assign job_span = RING_ADDR_W'(((12'd1 << job.payload.log2_points) >> 2) - 12'd1);
  assign start_word = (job.payload.end_word >= job_span) ?
                      job.payload.end_word - job_span :
                      job.payload.end_word + RING_ADDR_W'(RING_WORDS) - job_span;

  assign load_last = rd_valid && (load_count == last_load);

  // Stage counters
  logic [        STAGE_W-1:0] stage;
  logic [         HALF_W-1:0] butterfly;
  logic                       issuing;
  logic                       issue_done;
  logic                       stage_open;
  logic                       pipeline_empty;
  logic [        SHIFT_W-1:0] stage_shift;
  logic [           DATA_W:0] stage_level;
  logic [          EXP_W-1:0] exponent;
  logic [        STAGE_W-1:0] span_log2;
  logic [        POINT_W-1:0] low_mask;
  logic [        POINT_W-1:0] point_a;
  logic [    BANK_ADDR_W-1:0] address_a;
  logic [    BANK_ADDR_W-1:0] address_b;
  logic [TWIDDLE_INDEX_W-1:0] twiddle_index;

  assign span_log2 = points_log2 - 1'b1 - stage;
  assign low_mask = POINT_W'((12'd1 << span_log2) - 12'd1);
  assign point_a = ((POINT_W'(butterfly) & ~low_mask) << 1) | (POINT_W'(butterfly) & low_mask);
  assign address_a = point_a[POINT_W-1:1];
  assign address_b = address_a | BANK_ADDR_W'((12'd1 << span_log2) >> 1);
  assign twiddle_index = TWIDDLE_INDEX_W'((POINT_W'(butterfly) & low_mask) <<
                                          (stage + 4'(FFT_MAX_LOG2) - points_log2));
  assign issuing = (phase == PH_STAGE) && !issue_done;

  // Post counters
  logic [POINT_W-1:0] bin;
  logic               post_issuing;
  logic               post_done;
  logic [POINT_W-1:0] bin_address;
  logic [        9:0] range_bins;
  logic               bin_in_range;

  function automatic logic [POINT_W-1:0] reverse(input logic [POINT_W-1:0] value);
    for (int position = 0; position < POINT_W; position++) begin
      reverse[position] = value[POINT_W-1-position];
    end
  endfunction

  assign bin_address  = reverse(bin) >> (4'(FFT_MAX_LOG2) - points_log2);
  assign range_bins   = current.payload.search_range >> (4'(FFT_MAX_LOG2) - points_log2);
  assign post_issuing = (phase == PH_POST) && !post_done;

  // Bin k is in range when its frequency, k or k - N, is within the range
  always_comb begin
    if (bin <= (last_point >> 1)) begin
      bin_in_range = (12'(bin) <= 12'(range_bins));
    end else begin
      bin_in_range = ((12'(last_point) + 12'd1 - 12'(bin)) <= 12'(range_bins));
    end
  end

  // Butterfly pipeline: read, operands, two multiply stages, round, write
  logic                              read_valid;
  logic                              read_a_bank;
  logic        [    BANK_ADDR_W-1:0] write_addr_a       [WRITE_DEPTH];
  logic        [    BANK_ADDR_W-1:0] write_addr_b       [WRITE_DEPTH];
  logic                              write_bank_a       [WRITE_DEPTH];
  logic        [    WRITE_DEPTH-1:0] write_valid;
  logic        [TWIDDLE_INDEX_W-1:0] twiddle_index_held;
  logic signed [      TWIDDLE_W-1:0] w_re;
  logic signed [      TWIDDLE_W-1:0] w_im;
  complex_t                          operand_a;
  complex_t                          operand_b;
  logic                              result_valid;
  complex_t                          result_a;
  complex_t                          result_b;
  logic        [           DATA_W:0] result_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= '0;
    end else begin
      write_valid <= {write_valid[WRITE_DEPTH-2:0], issuing};
    end
  end

  always_ff @(posedge clk) begin
    write_addr_a[0]    <= address_a;
    write_addr_b[0]    <= address_b;
    write_bank_a[0]    <= parity(point_a);
    twiddle_index_held <= twiddle_index;
    for (int depth = 1; depth < WRITE_DEPTH; depth++) begin
      write_addr_a[depth] <= write_addr_a[depth-1];
      write_addr_b[depth] <= write_addr_b[depth-1];
      write_bank_a[depth] <= write_bank_a[depth-1];
    end
  end

  assign read_valid     = write_valid[0];
  assign read_a_bank    = write_bank_a[0];
  assign operand_a      = read_a_bank ? a_rdata[1] : a_rdata[0];
  assign operand_b      = read_a_bank ? a_rdata[0] : a_rdata[1];
  assign pipeline_empty = (write_valid == '0);

  // Shift a stage so that its results fit: each is at most twice the largest |re| + |im| before it
  logic [SHIFT_W-1:0] next_shift;

  assign next_shift = (stage_level[DATA_W:DATA_W-1] != '0) ? 2'd2 :
                      stage_level[DATA_W-2] ? 2'd1 : 2'd0;

  wr_fft_twiddle u_twiddle (
      .clk  (clk),
      .index(twiddle_index_held),
      .w_re (w_re),
      .w_im (w_im)
  );

  wr_fft_butterfly u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .shift    (stage_shift),
      .in_valid (read_valid),
      .in_a     (operand_a),
      .in_b     (operand_b),
      .w_re     (w_re),
      .w_im     (w_im),
      .out_valid(result_valid),
      .out_a    (result_a),
      .out_b    (result_b),
      .out_level(result_level)
  );

  // Equalize the halves while loading
  function automatic complex_t load_sample(input logic [7:0] packed_sample,
                                           input logic [1:0] extra_shift);
    logic signed [DATA_W-1:0] value_i;
    logic signed [DATA_W-1:0] value_q;
    value_i = DATA_W'($signed(packed_sample[3:0]));
    value_q = DATA_W'($signed(packed_sample[7:4]));
    load_sample.re = value_i <<< (LOAD_SHIFT + 32'(extra_shift));
    load_sample.im = value_q <<< (LOAD_SHIFT + 32'(extra_shift));
  endfunction

  logic     [     1:0] load_extra;
  complex_t            load_samples[4];
  logic                load_bank;
  logic     [DATA_W:0] load_level;

  function automatic logic [DATA_W:0] level(input complex_t value);
    logic [DATA_W:0] magnitude_re;
    logic [DATA_W:0] magnitude_im;
    magnitude_re = value.re[DATA_W-1] ? -(DATA_W + 1)'(value.re) : (DATA_W + 1)'(value.re);
    magnitude_im = value.im[DATA_W-1] ? -(DATA_W + 1)'(value.im) : (DATA_W + 1)'(value.im);
    level = magnitude_re + magnitude_im;
  endfunction

  always_comb begin
    if (load_count < first_half_words) begin
      load_extra = 2'(current.payload.scale_first - scale_low);
    end else begin
      load_extra = 2'(current.payload.scale_second - scale_low);
    end
    for (int lane = 0; lane < 4; lane++) begin
      load_samples[lane] = load_sample(rd_data[8*lane+:8], load_extra);
    end
    load_bank = ^load_count;
    load_level = level(load_samples[0]) | level(load_samples[1]) | level(load_samples[2]) |
        level(load_samples[3]);
  end

  // Post pipeline: read, capture, two multiply stages, power, track
  logic     [POST_DEPTH-1:0] post_valid;
  logic     [   POINT_W-1:0] post_bin     [POST_DEPTH];
  logic                      post_in_range[POST_DEPTH];
  logic                      post_bank;
  complex_t                  post_value;
  logic     [  2*DATA_W-1:0] square_re    [         2];
  logic     [  2*DATA_W-1:0] square_im    [         2];
  logic     [   POWER_W-1:0] power;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_valid <= '0;
    end else begin
      post_valid <= {post_valid[POST_DEPTH-2:0], post_issuing};
    end
  end

  always_ff @(posedge clk) begin
    post_bin[0]      <= bin;
    post_in_range[0] <= bin_in_range;
    post_bank        <= parity(bin_address);
    for (int depth = 1; depth < POST_DEPTH; depth++) begin
      post_bin[depth]      <= post_bin[depth-1];
      post_in_range[depth] <= post_in_range[depth-1];
    end
  end

  always_ff @(posedge clk) begin
    post_value   <= post_bank ? a_rdata[1] : a_rdata[0];
    square_re[0] <= $unsigned((2 * DATA_W)'(post_value.re) * (2 * DATA_W)'(post_value.re));
    square_im[0] <= $unsigned((2 * DATA_W)'(post_value.im) * (2 * DATA_W)'(post_value.im));
    square_re[1] <= square_re[0];
    square_im[1] <= square_im[0];
    power        <= square_re[1] + square_im[1];
  end

  // Bank port use by phase
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      a_en[bank]    = 1'b0;
      a_we[bank]    = 1'b0;
      a_addr[bank]  = '0;
      a_wdata[bank] = '0;
      b_en[bank]    = 1'b0;
      b_we[bank]    = 1'b0;
      b_addr[bank]  = '0;
      b_wdata[bank] = '0;
    end

    // Load: samples 0 and 3 of a word share a bank, 1 and 2 the other
    if (phase == PH_LOAD && rd_valid) begin
      for (int bank = 0; bank < 2; bank++) begin
        a_en[bank]   = 1'b1;
        a_we[bank]   = 1'b1;
        a_addr[bank] = {load_count, 1'b0};
        b_en[bank]   = 1'b1;
        b_we[bank]   = 1'b1;
        b_addr[bank] = {load_count, 1'b1};
      end
      a_wdata[load_bank]  = load_samples[0];
      b_wdata[load_bank]  = load_samples[3];
      a_wdata[!load_bank] = load_samples[1];
      b_wdata[!load_bank] = load_samples[2];
    end

    // Stages: port A reads the next pair, port B writes back a finished one
    if (issuing) begin
      a_en[parity(point_a)] = 1'b1;
      a_addr[parity(point_a)] = address_a;
      a_en[!parity(point_a)] = 1'b1;
      a_addr[!parity(point_a)] = address_b;
    end
    if (result_valid) begin
      b_en[write_bank_a[WRITE_DEPTH-1]]    = 1'b1;
      b_we[write_bank_a[WRITE_DEPTH-1]]    = 1'b1;
      b_addr[write_bank_a[WRITE_DEPTH-1]]  = write_addr_a[WRITE_DEPTH-1];
      b_wdata[write_bank_a[WRITE_DEPTH-1]] = result_a;
      b_en[!write_bank_a[WRITE_DEPTH-1]]   = 1'b1;
      b_we[!write_bank_a[WRITE_DEPTH-1]]   = 1'b1;
      b_addr[!write_bank_a[WRITE_DEPTH-1]] = write_addr_b[WRITE_DEPTH-1];
      b_wdata[!write_bank_a[WRITE_DEPTH-1]] = result_b;
    end

    // Post: one bin a cycle in natural order
    if (post_issuing) begin
      a_en[parity(bin_address)]   = 1'b1;
      a_addr[parity(bin_address)] = bin_address[POINT_W-1:1];
    end
  end

  // Peak, neighbours and range sum
  logic [POINT_W-1:0] peak_bin;
  logic [POWER_W-1:0] peak;
  logic [POWER_W-1:0] left;
  logic [POWER_W-1:0] right;
  logic               left_in_range;
  logic               right_in_range;
  logic               capture_right;
  logic [POWER_W-1:0] previous_power;
  logic               previous_in_range;
  logic [POWER_W-1:0] first_power;
  logic [  SUM_W-1:0] range_sum;
  logic [COUNT_W-1:0] range_count;
  logic               track_valid;
  logic [POINT_W-1:0] track_bin;
  logic               track_in_range;
  logic               new_peak;

  assign track_valid    = post_valid[POST_DEPTH-1];
  assign track_bin      = post_bin[POST_DEPTH-1];
  assign track_in_range = post_in_range[POST_DEPTH-1];
  assign new_peak       = track_in_range && ((track_bin == '0) || (power > peak));

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase             <= PH_IDLE;
      current           <= '0;
      read_count        <= '0;
      load_count        <= '0;
      rd_en             <= 1'b0;
      rd_channel        <= '0;
      rd_word           <= '0;
      stage             <= '0;
      butterfly         <= '0;
      issue_done        <= 1'b0;
      stage_open        <= 1'b0;
      stage_shift       <= '0;
      stage_level       <= '0;
      exponent          <= '0;
      bin               <= '0;
      post_done         <= 1'b0;
      peak_bin          <= '0;
      peak              <= '0;
      left              <= '0;
      right             <= '0;
      left_in_range     <= 1'b0;
      right_in_range    <= 1'b0;
      capture_right     <= 1'b0;
      previous_power    <= '0;
      previous_in_range <= 1'b0;
      first_power       <= '0;
      range_sum         <= '0;
      range_count       <= '0;
    end else begin
      case (phase)
        PH_IDLE: begin
          if (job_valid) begin
            phase       <= PH_LOAD;
            current     <= job;
            read_count  <= '0;
            load_count  <= '0;
            rd_en       <= 1'b1;
            rd_channel  <= job.channel;
            rd_word     <= start_word;
            stage_level <= '0;
          end
        end

        PH_LOAD: begin
          if (rd_en) begin
            rd_word    <= (rd_word == LAST_WORD) ? '0 : rd_word + 1'b1;
            read_count <= read_count + 1'b1;
            if (read_count == last_load) begin
              rd_en <= 1'b0;
            end
          end
          if (rd_valid) begin
            load_count  <= load_count + 1'b1;
            stage_level <= stage_level | load_level;
          end
          if (load_last) begin
            phase      <= PH_STAGE;
            stage      <= '0;
            stage_open <= 1'b1;
            issue_done <= 1'b1;
            exponent   <= EXP_W'(scale_low);
          end
        end

        PH_STAGE: begin
          if (result_valid) begin
            stage_level <= stage_level | result_level;
          end
          if (issuing) begin
            butterfly <= butterfly + 1'b1;
            if (butterfly == last_butterfly) begin
              issue_done <= 1'b1;
            end
          end else if (pipeline_empty) begin
            if (stage_open) begin
              // Take the stage's shift from the largest result of the stage before
              stage_open  <= 1'b0;
              issue_done  <= 1'b0;
              butterfly   <= '0;
              stage_level <= '0;
              stage_shift <= next_shift;
              exponent    <= exponent + EXP_W'(next_shift);
            end else if (stage == points_log2 - 1'b1) begin
              phase         <= PH_POST;
              bin           <= '0;
              post_done     <= 1'b0;
              range_sum     <= '0;
              range_count   <= '0;
              capture_right <= 1'b0;
            end else begin
              stage      <= stage + 1'b1;
              stage_open <= 1'b1;
            end
          end
        end

        PH_POST: begin
          if (post_issuing) begin
            bin <= bin + 1'b1;
            if (bin == last_point) begin
              post_done <= 1'b1;
            end
          end
          if (track_valid) begin
            previous_power    <= power;
            previous_in_range <= track_in_range;
            if (track_bin == '0) begin
              first_power <= power;
            end
            if (track_in_range) begin
              range_sum   <= range_sum + SUM_W'(power);
              range_count <= range_count + 1'b1;
            end
            if (new_peak) begin
              peak_bin      <= track_bin;
              peak          <= power;
              left          <= previous_power;
              left_in_range <= previous_in_range;
              capture_right <= 1'b1;
            end else if (capture_right) begin
              right          <= power;
              right_in_range <= track_in_range;
              capture_right  <= 1'b0;
            end
          end
          if (post_done && post_valid == '0) begin
            phase <= PH_FIXUP;
          end
        end

        // Wrap the neighbours of a peak at either end of the spectrum
        PH_FIXUP: begin
          if (peak_bin == '0) begin
            left          <= previous_power;
            left_in_range <= previous_in_range;
          end
          if (capture_right) begin
            right          <= first_power;
            right_in_range <= 1'b1;
            capture_right  <= 1'b0;
          end
          phase <= PH_DONE;
        end

        PH_DONE: begin
          if (summary_ready) begin
            phase <= PH_IDLE;
          end
        end

        default: phase <= PH_IDLE;
      endcase
    end
  end

  assign job_ready     = (phase == PH_IDLE);
  assign busy          = (phase != PH_IDLE);
  assign summary_valid = (phase == PH_DONE);

  always_comb begin
    summary                = '0;
    summary.channel        = current.channel;
    summary.epoch          = current.payload.epoch;
    summary.end_frame      = current.end_frame;
    summary.end_stamp      = current.payload.end_stamp;
    summary.threshold      = current.payload.threshold;
    summary.log2_points    = points_log2;
    summary.exponent       = exponent;
    summary.peak_bin       = peak_bin;
    summary.peak           = peak;
    summary.left           = left;
    summary.right          = right;
    summary.left_in_range  = left_in_range;
    summary.right_in_range = right_in_range;
    summary.range_sum      = range_sum;
    summary.range_count    = range_count;
  end

endmodule
