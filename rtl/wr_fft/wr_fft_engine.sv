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
    input  logic [           31:0] rd_data_lane1,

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
  localparam int unsigned WEIGHED_DEPTH = POST_DEPTH + WEIGHT_LATENCY;
  localparam int unsigned WRITE_DEPTH = 5;
  localparam logic [RING_ADDR_W-1:0] LAST_WORD = RING_ADDR_W'(RING_WORDS - 1);

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_LOAD,
    PH_STAGE,
    PH_SUM,
    PH_WEIGH,
    PH_POST,
    PH_FIXUP,
    PH_LEVELS,
    PH_DONE
  } phase_e;

  phase_e                    phase;
  fft_job_t                  current;
  logic     [   POINT_W-1:0] last_point;
  logic     [    HALF_W-1:0] last_butterfly;
  logic     [    LOAD_W-1:0] last_load;
  logic     [    LOAD_W-1:0] first_half_words;
  logic     [FFT_LOG2_W-1:0] points_log2;
  logic                      combined;
  logic     [     LANES-1:0] lane_enable;
  logic     [   SCALE_W-1:0] scale_first      [LANES];
  logic     [   SCALE_W-1:0] scale_second     [LANES];
  logic     [   SCALE_W-1:0] scale_low        [LANES];

  assign points_log2 = current.payload.log2_points;
  assign last_point = POINT_W'((12'd1 << points_log2) - 12'd1);
  assign last_butterfly = HALF_W'(last_point >> 1);
  assign last_load = LOAD_W'(last_point >> 2);
  assign first_half_words = LOAD_W'((12'd1 << points_log2) >> 3);

  // Lane 1 works only for a combined window whose samples all had antenna B
  assign combined = current.combine.combined;
  assign lane_enable = {combined && current.combine.lane1_present, 1'b1};
  assign scale_first[0] = current.payload.scale_first;
  assign scale_second[0] = current.payload.scale_second;
  assign scale_first[1] = current.combine.lane1_scale_first;
  assign scale_second[1] = current.combine.lane1_scale_second;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      scale_low[lane] = (scale_first[lane] < scale_second[lane]) ? scale_first[lane] :
                        scale_second[lane];
    end
  end

  function automatic logic parity(input logic [POINT_W-1:0] point);
    parity = ^point;
  endfunction

  // Bank ports, shared by the lanes
  logic                   a_en       [2];
  logic                   a_we       [2];
  logic [BANK_ADDR_W-1:0] a_addr     [2];
  logic                   b_en       [2];
  logic                   b_we       [2];
  logic [BANK_ADDR_W-1:0] b_addr     [2];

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
  logic [        SHIFT_W-1:0] stage_shift    [LANES];
  logic [           DATA_W:0] stage_level    [LANES];
  logic [          EXP_W-1:0] exponent       [LANES];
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
  assign post_issuing = (phase == PH_SUM || phase == PH_POST) && !post_done;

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
  // Lane 0's copy of the butterfly valid serves both lanes
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          LANES-1:0] lane_result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              result_valid;
  logic        [           DATA_W:0] result_level       [      LANES];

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
  assign result_valid   = lane_result_valid[0];
  assign pipeline_empty = (write_valid == '0);

  // Shift a stage so that its results fit: each is at most twice the largest |re| + |im| before it
  logic [SHIFT_W-1:0] next_shift[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      next_shift[lane] = (stage_level[lane][DATA_W:DATA_W-1] != '0) ? 2'd2 :
                         stage_level[lane][DATA_W-2] ? 2'd1 : 2'd0;
    end
  end

  wr_fft_twiddle u_twiddle (
      .clk  (clk),
      .index(twiddle_index_held),
      .w_re (w_re),
      .w_im (w_im)
  );

  // Equalize the halves while loading
  logic [     1:0] load_extra [LANES];
  logic            load_bank;
  logic            load_write;
  logic [DATA_W:0] load_level [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (load_count < first_half_words) begin
        load_extra[lane] = 2'(scale_first[lane] - scale_low[lane]);
      end else begin
        load_extra[lane] = 2'(scale_second[lane] - scale_low[lane]);
      end
    end
  end

  assign load_bank  = ^load_count;
  assign load_write = (phase == PH_LOAD) && rd_valid;

  // Post pipeline: read, capture, two multiply stages, power, then four weighting stages
  logic [WEIGHED_DEPTH-1:0] post_valid;
  logic [      POINT_W-1:0] post_bin     [WEIGHED_DEPTH];
  logic                     post_in_range[WEIGHED_DEPTH];
  logic                     post_aided   [WEIGHED_DEPTH];
  logic                     bin_aided;
  logic                     post_bank;
  logic [      POWER_W-1:0] lane_power   [        LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_valid <= '0;
    end else begin
      post_valid <= {post_valid[WEIGHED_DEPTH-2:0], post_issuing};
    end
  end

  always_ff @(posedge clk) begin
    post_bin[0]      <= bin;
    post_in_range[0] <= bin_in_range;
    post_aided[0]    <= bin_aided;
    post_bank        <= parity(bin_address);
    for (int depth = 1; depth < WEIGHED_DEPTH; depth++) begin
      post_bin[depth]      <= post_bin[depth-1];
      post_in_range[depth] <= post_in_range[depth-1];
      post_aided[depth]    <= post_aided[depth-1];
    end
  end

  // Datapath lanes in lockstep
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wr_fft_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .enable      (lane_enable[lane]),
        .a_en        (a_en),
        .a_we        (a_we),
        .a_addr      (a_addr),
        .b_en        (b_en),
        .b_we        (b_we),
        .b_addr      (b_addr),
        .load_write  (load_write),
        .load_bank   (load_bank),
        .load_extra  (load_extra[lane]),
        .rd_data     ((lane == 0) ? rd_data : rd_data_lane1),
        .load_level  (load_level[lane]),
        .read_valid  (read_valid),
        .read_a_bank (read_a_bank),
        .result_bank (write_bank_a[WRITE_DEPTH-1]),
        .shift       (stage_shift[lane]),
        .w_re        (w_re),
        .w_im        (w_im),
        .result_valid(lane_result_valid[lane]),
        .result_level(result_level[lane]),
        .post_bank   (post_bank),
        .power       (lane_power[lane])
    );
  end

  // Bank port use by phase
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      a_en[bank]   = 1'b0;
      a_we[bank]   = 1'b0;
      a_addr[bank] = '0;
      b_en[bank]   = 1'b0;
      b_we[bank]   = 1'b0;
      b_addr[bank] = '0;
    end

    // Load: four samples a word, two in each bank
    if (load_write) begin
      for (int bank = 0; bank < 2; bank++) begin
        a_en[bank]   = 1'b1;
        a_we[bank]   = 1'b1;
        a_addr[bank] = {load_count, 1'b0};
        b_en[bank]   = 1'b1;
        b_we[bank]   = 1'b1;
        b_addr[bank] = {load_count, 1'b1};
      end
    end

    // Stages: port A reads the next pair, port B writes back a finished one
    if (issuing) begin
      a_en[parity(point_a)] = 1'b1;
      a_addr[parity(point_a)] = address_a;
      a_en[!parity(point_a)] = 1'b1;
      a_addr[!parity(point_a)] = address_b;
    end
    if (result_valid) begin
      b_en[write_bank_a[WRITE_DEPTH-1]] = 1'b1;
      b_we[write_bank_a[WRITE_DEPTH-1]] = 1'b1;
      b_addr[write_bank_a[WRITE_DEPTH-1]] = write_addr_a[WRITE_DEPTH-1];
      b_en[!write_bank_a[WRITE_DEPTH-1]] = 1'b1;
      b_we[!write_bank_a[WRITE_DEPTH-1]] = 1'b1;
      b_addr[!write_bank_a[WRITE_DEPTH-1]] = write_addr_b[WRITE_DEPTH-1];
    end

    // Post: one bin a cycle in natural order
    if (post_issuing) begin
      a_en[parity(bin_address)]   = 1'b1;
      a_addr[parity(bin_address)] = bin_address[POINT_W-1:1];
    end
  end

  // Peak, neighbours and range sum
  logic [POINT_W-1:0]                   peak_bin;
  logic [POWER_W-1:0]                   peak;
  logic [POWER_W-1:0]                   left;
  logic [POWER_W-1:0]                   right;
  logic                                 left_in_range;
  logic                                 right_in_range;
  logic                                 capture_right;
  logic [POWER_W-1:0]                   previous_power;
  logic                                 previous_in_range;
  logic [POWER_W-1:0]                   first_power;
  logic [  SUM_W-1:0]                   range_sum;
  logic [COUNT_W-1:0]                   range_count;
  logic                                 sum_valid;
  logic                                 track_valid;
  logic [POINT_W-1:0]                   track_bin;
  logic                                 track_in_range;
  logic [POWER_W-1:0]                   power;
  logic                                 new_peak;
  logic                                 post_drained;

  // Noise-floor weighting of a combined window
  logic [  SUM_W-1:0]                   lane_sum          [LANES];
  logic                                 sum_drained;
  logic                                 weigh_done;
  logic [  LANES-1:0]                   lane_weighted;
  logic [  LANES-1:0][LANE_SHIFT_W-1:0] lane_shift;
  logic [POWER_W-1:0]                   weighted_power;
  logic [  SUM_W-1:0]                   floor_sum         [LANES];
  logic [COUNT_W-1:0]                   floor_count;
  logic                                 levels_start;
  logic                                 levels_done;

  assign sum_drained = (phase == PH_SUM) && post_done && (post_valid[POST_DEPTH-1:0] == '0);
  assign floor_count = range_count - 1'b1 - COUNT_W'(left_in_range) - COUNT_W'(right_in_range);

  wr_fft_weight u_weight (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (sum_drained),
      .lane_active   (lane_enable),
      .lane_sum      (lane_sum),
      .lane_exponent (exponent),
      .range_count   (range_count),
      .done          (weigh_done),
      .lane_weighted (lane_weighted),
      .levels_start  (levels_start),
      .floor_sum     (floor_sum),
      .floor_count   (floor_count),
      .levels_done   (levels_done),
      .lane_shift    (lane_shift),
      .enable        (combined && (phase == PH_POST)),
      .lane_power    (lane_power),
      .weighted_power(weighted_power)
  );

  // Each lane's power at the peak of P, for its floor without the peak bins
  for (genvar lane = 0; lane < LANES; lane++) begin : g_peak
    wr_fft_lane_peak u_lane_peak (
        .clk           (clk),
        .enable        (combined && (phase == PH_POST)),
        .power         (lane_power[lane]),
        .track         (combined && track_valid),
        .first_bin     (track_bin == '0),
        .new_peak      (new_peak),
        .capture_right (capture_right),
        .fixup         (combined && (phase == PH_FIXUP)),
        .peak_at_first (peak_bin == '0),
        .measure       (combined && (phase == PH_LEVELS)),
        .lane_sum      (lane_sum[lane]),
        .left_in_range (left_in_range),
        .right_in_range(right_in_range),
        .floor_sum     (floor_sum[lane])
    );
  end

  // Start the levels once the lanes' floors have been registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      levels_start <= 1'b0;
    end else begin
      levels_start <= combined && (phase == PH_FIXUP);
    end
  end

  // A combined window tracks the weighted power, four stages later
  assign sum_valid = (phase == PH_SUM) && post_valid[POST_DEPTH-1];
  assign track_valid    = (phase == PH_POST) &&
                          (combined ? post_valid[WEIGHED_DEPTH-1] : post_valid[POST_DEPTH-1]);
  assign track_bin = combined ? post_bin[WEIGHED_DEPTH-1] : post_bin[POST_DEPTH-1];
  assign track_in_range = combined ? post_in_range[WEIGHED_DEPTH-1] : post_in_range[POST_DEPTH-1];
  assign power = combined ? weighted_power : lane_power[0];
  assign new_peak = track_in_range && ((track_bin == '0) || (power > peak));
  assign post_drained   = post_done && (combined ? (post_valid == '0) :
                                                   (post_valid[POST_DEPTH-1:0] == '0));

  // Second peak over the aided bins, from the same power in the same pass
  logic               aided_found;
  logic [POINT_W-1:0] aided_peak_bin;
  logic [POWER_W-1:0] aided_peak;
  logic [POWER_W-1:0] aided_left;
  logic [POWER_W-1:0] aided_right;

  wr_fft_aided_peak u_aided_peak (
      .clk           (clk),
      .rst_n         (rst_n),
      .setup         (phase == PH_LOAD),
      .active        (current.aid.aid_active),
      .frequency     (current.aid.aid_frequency),
      .range         (current.aid.aid_range),
      .log2_points   (points_log2),
      .bin           (bin),
      .bin_in_range  (bin_in_range),
      .bin_aided     (bin_aided),
      .clear         (phase == PH_STAGE),
      .track         (track_valid),
      .track_bin     (track_bin),
      .track_aided   (combined ? post_aided[WEIGHED_DEPTH-1] : post_aided[POST_DEPTH-1]),
      .power         (power),
      .previous_power(previous_power),
      .fixup         (phase == PH_FIXUP),
      .first_power   (first_power),
      .found         (aided_found),
      .peak_bin      (aided_peak_bin),
      .peak          (aided_peak),
      .left          (aided_left),
      .right         (aided_right)
  );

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
      for (int lane = 0; lane < LANES; lane++) begin
        stage_shift[lane] <= '0;
        stage_level[lane] <= '0;
        exponent[lane]    <= '0;
        lane_sum[lane]    <= '0;
      end
    end else begin
      case (phase)
        PH_IDLE: begin
          if (job_valid) begin
            phase      <= PH_LOAD;
            current    <= job;
            read_count <= '0;
            load_count <= '0;
            rd_en      <= 1'b1;
            rd_channel <= job.channel;
            rd_word    <= start_word;
            for (int lane = 0; lane < LANES; lane++) begin
              stage_level[lane] <= '0;
            end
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
            load_count <= load_count + 1'b1;
            for (int lane = 0; lane < LANES; lane++) begin
              stage_level[lane] <= stage_level[lane] | load_level[lane];
            end
          end
          if (load_last) begin
            phase      <= PH_STAGE;
            stage      <= '0;
            stage_open <= 1'b1;
            issue_done <= 1'b1;
            for (int lane = 0; lane < LANES; lane++) begin
              exponent[lane] <= EXP_W'(scale_low[lane]);
            end
          end
        end

        PH_STAGE: begin
          if (result_valid) begin
            for (int lane = 0; lane < LANES; lane++) begin
              stage_level[lane] <= stage_level[lane] | result_level[lane];
            end
          end
          if (issuing) begin
            butterfly <= butterfly + 1'b1;
            if (butterfly == last_butterfly) begin
              issue_done <= 1'b1;
            end
          end else if (pipeline_empty) begin
            if (stage_open) begin
              // Take the stage's shift from the largest result of the stage before
              stage_open <= 1'b0;
              issue_done <= 1'b0;
              butterfly  <= '0;
              for (int lane = 0; lane < LANES; lane++) begin
                stage_level[lane] <= '0;
                stage_shift[lane] <= next_shift[lane];
                exponent[lane]    <= exponent[lane] + EXP_W'(next_shift[lane]);
              end
            end else if (stage == points_log2 - 1'b1) begin
              phase         <= combined ? PH_SUM : PH_POST;
              bin           <= '0;
              post_done     <= 1'b0;
              range_sum     <= '0;
              range_count   <= '0;
              capture_right <= 1'b0;
              for (int lane = 0; lane < LANES; lane++) begin
                lane_sum[lane] <= '0;
              end
            end else begin
              stage      <= stage + 1'b1;
              stage_open <= 1'b1;
            end
          end
        end

        // Each lane's sum over the bins in range, for its floor
        PH_SUM: begin
          if (post_issuing) begin
            bin <= bin + 1'b1;
            if (bin == last_point) begin
              post_done <= 1'b1;
            end
          end
          if (sum_valid && post_in_range[POST_DEPTH-1]) begin
            range_count <= range_count + 1'b1;
            for (int lane = 0; lane < LANES; lane++) begin
              if (lane_enable[lane]) begin
                lane_sum[lane] <= lane_sum[lane] + SUM_W'(lane_power[lane]);
              end
            end
          end
          if (sum_drained) begin
            phase <= PH_WEIGH;
          end
        end

        PH_WEIGH: begin
          if (weigh_done) begin
            phase       <= PH_POST;
            bin         <= '0;
            post_done   <= 1'b0;
            range_count <= '0;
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
          if (post_drained) begin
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
          phase <= combined ? PH_LEVELS : PH_DONE;
        end

        PH_LEVELS: begin
          if (levels_done) begin
            phase <= PH_DONE;
          end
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
    summary.exponent       = combined ? '0 : exponent[0];
    summary.peak_bin       = peak_bin;
    summary.peak           = peak;
    summary.left           = left;
    summary.right          = right;
    summary.left_in_range  = left_in_range;
    summary.right_in_range = right_in_range;
    summary.range_sum      = range_sum;
    summary.range_count    = range_count;
    summary.lane_weighted  = combined ? lane_weighted : LANES'(1);
    summary.lane_shift     = combined ? lane_shift : '0;
    summary.aid_active     = current.aid.aid_active;
    summary.aid_threshold  = current.aid.aid_threshold;
    summary.aided_found    = aided_found;
    summary.aided_peak_bin = aided_peak_bin;
    summary.aided_peak     = aided_peak;
    summary.aided_left     = aided_left;
    summary.aided_right    = aided_right;
  end

endmodule
