// Tracker internal types

package wr_trk_pkg;
  import wr_pkg::*;

  // Symbol timing
  localparam int unsigned TENTATIVE_OFFSET = 15;
  localparam int unsigned NOMINAL_LAST = TAP_SAMPLES_PER_SYMBOL - 1;

  // Normalised values: a symbol at the mean amplitude reads 256
  localparam int unsigned NORM_BITS = 8;
  localparam int unsigned NORM_W = 12;
  localparam int unsigned SOFT_SHIFT = NORM_BITS - 2;

  // Averages, lock window and slip threshold
  localparam int unsigned AMP_SHIFT = 4;
  localparam int unsigned MOMENT_SHIFT_MAX = 10;
  localparam int unsigned MOMENT_COUNT_W = 10;
  localparam int unsigned LOCK_WINDOW = 32;
  localparam int unsigned TIMING_SHIFT = 4;
  localparam int unsigned TIMING_DEAD_BAND = 4;

  // Carrier loop gains, narrowed in FRAME
  localparam int unsigned LOOP_GAIN_W = 4;
  localparam logic [LOOP_GAIN_W-1:0] FRAME_KP_STEP = 1;
  localparam logic [LOOP_GAIN_W-1:0] FRAME_KI_STEP = 2;

  // Word widths
  localparam int unsigned ROTATED_W = TAP_W + 1;
  localparam int unsigned PROMPT_W = 22;
  localparam int unsigned EDGE_W = 20;
  localparam int unsigned AMP_W = 22;
  localparam int unsigned AMP_EXP_W = 5;
  localparam int unsigned ERROR_W = NORM_W + 1;
  localparam int unsigned TIMING_ACC_W = 22;
  localparam int unsigned LOCK_W = 18;
  // The rounding of an averaging step depends on the moment's own low bits, so it does not
  // average out. Keep 8 more fraction bits in the first moment than its longest step.
  localparam int unsigned MU_FRACTION = 18;
  localparam int unsigned M2_FRACTION = 12;
  localparam int unsigned ROOT_FRACTION = 8;
  localparam int unsigned MU_W = NORM_W + MU_FRACTION;
  localparam int unsigned M2_W = 2 * NORM_W - 1 + M2_FRACTION;
  localparam int unsigned MU_ROOT_SHIFT = MU_FRACTION - ROOT_FRACTION;
  localparam int unsigned M2_ALIGN = 2 * ROOT_FRACTION - M2_FRACTION;
  localparam int unsigned MU_ROOT_W = MU_W - MU_ROOT_SHIFT;
  localparam int unsigned MU_SQUARE_W = 2 * (MU_ROOT_W + 1);
  localparam int unsigned VARIANCE_W = M2_W + M2_ALIGN + 1;
  localparam int unsigned VARIANCE_EXP_W = 6;
  localparam int unsigned ESN0_PRODUCT_W = MU_SQUARE_W + 17;
  localparam int unsigned MOMENT_HOLDOFF = 48;

  // The DDC's halfbands smooth every transition, so a symbol loses some of its amplitude for
  // each transition beside it. The moments add each side's loss, learned from the burst, back
  // to the symbol with one fraction bit, so the loss counts neither as noise nor against the
  // signal. Both losses start at 4.5, the mean loss of a transition.
  localparam int unsigned MOMENT_VALUE_W = NORM_W + 2;
  localparam int unsigned LOSS_W = 15;
  localparam int unsigned LOSS_FRACTION = 8;
  localparam int unsigned LOSS_START = 9 << (LOSS_FRACTION - 1);
  localparam int unsigned LOSS_VALUE_SHIFT = LOSS_FRACTION - 1;
  localparam int unsigned LEARN_SHIFT = 6;
  localparam int unsigned RESIDUAL_FRACTION = LOSS_FRACTION + 1;
  localparam int unsigned LOSS_STEP_SHIFT = RESIDUAL_FRACTION - LOSS_FRACTION + LEARN_SHIFT;
  localparam int unsigned RESIDUAL_W = 24;
  localparam int unsigned COUNT_W = 5;

  // Lane combiner. Estimates keep 12 fraction bits, so the longest average (2^11 symbols) never
  // stalls, and the weights are divided by the lanes' summed Es/N0, so a combined symbol reads 2^15.
  localparam int unsigned ESTIMATE_FRACTION = 12;
  localparam int unsigned VARIANCE_FRACTION = 4;
  localparam int unsigned ESTIMATE_W = 36;
  localparam int unsigned VARIANCE_W_EST = 50;
  localparam int unsigned ERROR_SQUARE_W = 46;
  localparam int unsigned ESTIMATE_COUNT_W = 12;
  localparam int unsigned SNR_FRACTION = 8;
  localparam int unsigned SNR_W = 22;
  localparam int unsigned SNR_MAX_LOG2 = 12;
  localparam int unsigned ESTIMATE_HOLD = 8;
  localparam int unsigned ESTIMATE_MIN = 4;
  localparam int unsigned VARIANCE_MIN = 4;
  localparam int unsigned SPAN_BASE = 4;
  localparam int unsigned SHARE_AVERAGE_FRACTION = 10;
  localparam int unsigned SHARE_AVERAGE_W = SNR_W + SHARE_AVERAGE_FRACTION;
  localparam int unsigned SHARE_SHIFT_MAX = 8;
  localparam int unsigned SHARE_COUNT_W = 10;
  localparam int unsigned WEIGHT_W = 17;
  localparam int unsigned WEIGHT_OFFSET = 8;
  localparam int unsigned UNIT_LOG2 = 15;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned UNIT_W = 17;
  localparam int unsigned ANGLE_W = 10;
  localparam int unsigned COMBINED_W = WEIGHT_W + PROMPT_W + 3;

  // Slot tag
  typedef struct packed {
    logic [CHANNEL_W-1:0]   channel;
    logic [EPOCH_W-1:0]     epoch;
    logic [FRAME_W-1:0]     frame;
    logic [STAMP_W-1:0]     stamp;
    logic                   tracking;
    logic [2:0]             word_shift;
    logic [LOOP_GAIN_W-1:0] loop_kp;
    logic [LOOP_GAIN_W-1:0] loop_ki;
    logic [3:0]             timing_gain;
    logic [3:0]             lock_windows;
    logic [NCO_W-1:0]       nco_word;
    logic                   combined;
    logic                   antenna_b;
    logic [2:0]             span;
  } tag_t;

  // Combination of a symbol end, carried to the output
  typedef struct packed {
    logic               use_weights;
    logic               weigh;
    logic               absent;
    logic               rotate;
    logic [ANGLE_W-1:0] delta;
    logic [SHARE_W-1:0] b_share;
  } combine_tag_t;

  // Loop oscillator, one word per channel
  typedef struct packed {
    logic [NCO_W-1:0]        phase;
    logic signed [NCO_W-1:0] freq;
  } oscillator_t;

  // Symbol state, one word per channel
  typedef struct packed {
    logic [3:0]                     sample_index;
    logic [COUNT_W-1:0]             count;
    logic [COUNT_W-1:0]             last;
    logic signed [PROMPT_W-1:0]     prompt_i;
    logic signed [PROMPT_W-1:0]     prompt_q;
    logic signed [EDGE_W-1:0]       early;
    logic signed [EDGE_W-1:0]       late;
    logic signed [EDGE_W-1:0]       boundary;
    logic                           boundary_valid;
    logic                           decision_valid;
    logic                           decision;
    logic                           partial;
    logic                           amp_valid;
    logic [AMP_W-1:0]               amp;
    logic signed [TIMING_ACC_W-1:0] timing_acc;
    logic [4:0]                     lock_count;
    logic signed [LOCK_W-1:0]       lock_sum;
    logic [LOCK_W-1:0]              mag_sum;
    logic [3:0]                     fail_count;
    logic                           locked;
    logic                           lol_sent;
    logic [GAIN_W-1:0]              gain;
    logic                           amp_combined;
    logic                           rotated;
  } symbol_ctx_t;

  // Lane 1 and the quadrature edges of lane 0, one word per combined channel
  typedef struct packed {
    logic signed [PROMPT_W-1:0] prompt_i;
    logic signed [PROMPT_W-1:0] prompt_q;
    logic signed [EDGE_W-1:0]   early0_q;
    logic signed [EDGE_W-1:0]   late0_q;
    logic signed [EDGE_W-1:0]   boundary0_q;
    logic signed [EDGE_W-1:0]   early_i;
    logic signed [EDGE_W-1:0]   early_q;
    logic signed [EDGE_W-1:0]   late_i;
    logic signed [EDGE_W-1:0]   late_q;
    logic signed [EDGE_W-1:0]   boundary_i;
    logic signed [EDGE_W-1:0]   boundary_q;
    logic                       absent;
    logic [GAIN_W-1:0]          gain;
  } lane1_ctx_t;

  // Combiner word for a channel's next symbol
  typedef struct packed {
    logic signed [WEIGHT_W-1:0] weight0_i;
    logic signed [WEIGHT_W-1:0] weight0_q;
    logic signed [WEIGHT_W-1:0] weight1_i;
    logic signed [WEIGHT_W-1:0] weight1_q;
    logic [OFFSET_W-1:0]        offset;
    logic [AMP_W-1:0]           amplitude;
    logic                       combining;
    logic                       rotate;
    logic [ANGLE_W-1:0]         delta;
    logic [SHARE_W-1:0]         b_share;
  } weights_t;

  // Symbol handed to the combiner
  typedef struct packed {
    logic [CHANNEL_W-1:0]       channel;
    logic signed [PROMPT_W-1:0] prompt0_i;
    logic signed [PROMPT_W-1:0] prompt0_q;
    logic signed [PROMPT_W-1:0] prompt1_i;
    logic signed [PROMPT_W-1:0] prompt1_q;
    logic                       negative;
    logic [GAIN_W-1:0]          gain0;
    logic [GAIN_W-1:0]          gain1;
    logic                       first;
    logic                       absent;
    logic [2:0]                 span;
  } combine_entry_t;

  // Combiner state, one word per channel
  typedef struct packed {
    logic signed [ESTIMATE_W-1:0] h0_i;
    logic signed [ESTIMATE_W-1:0] h0_q;
    logic signed [ESTIMATE_W-1:0] h1_i;
    logic signed [ESTIMATE_W-1:0] h1_q;
    logic [VARIANCE_W_EST-1:0]    variance0;
    logic [VARIANCE_W_EST-1:0]    variance1;
    logic [ESTIMATE_COUNT_W-1:0]  count0;
    logic [ESTIMATE_COUNT_W-1:0]  count1;
    logic [GAIN_W-1:0]            gain0;
    logic [GAIN_W-1:0]            gain1;
    logic                         reference_lane;
    logic                         stale1;
    logic                         pending;
    logic [ANGLE_W-1:0]           delta;
    logic [SHARE_AVERAGE_W-1:0]   share0;
    logic [SHARE_AVERAGE_W-1:0]   share1;
    logic [SHARE_COUNT_W-1:0]     share_count;
  } estimates_t;

  // Es/N0 moments, one word per channel
  typedef struct packed {
    logic                      valid;
    logic [MOMENT_COUNT_W-1:0] count;
    logic [MU_W-1:0]           mu;
    logic [M2_W-1:0]           m2;
    logic signed [LOSS_W-1:0]  lead_loss;
    logic signed [LOSS_W-1:0]  trail_loss;
    logic [NORM_W-1:0]         held_abs;
    logic                      held_lead;
  } moments_t;

  // Values formed at the sample, used at the symbol
  typedef struct packed {
    logic                       process;
    logic signed [PROMPT_W-1:0] prompt_i;
    logic signed [PROMPT_W-1:0] prompt_q;
    logic [AMP_W-1:0]           abs_i;
    logic [AMP_W-1:0]           magnitude;
    logic                       boundary_valid;
    logic signed [EDGE_W-1:0]   boundary;
  } work_t;

  // The same, past the normalisation
  typedef struct packed {
    logic             process;
    logic             negative;
    logic [AMP_W-1:0] abs_i;
    logic [AMP_W-1:0] magnitude;
    logic             boundary_valid;
  } late_work_t;

  // Tag fields that reach the outputs
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [FRAME_W-1:0]   frame;
    logic [STAMP_W-1:0]   stamp;
    logic                 tracking;
    logic [2:0]           word_shift;
    logic [NCO_W-1:0]     nco_word;
  } out_tag_t;

  // Combiner datapath: four shared multipliers, two reciprocals
  localparam int unsigned COMBINE_MUL_A_W = 51;
  localparam int unsigned COMBINE_MUL_B_W = 26;
  localparam int unsigned COMBINE_PRODUCT_W = COMBINE_MUL_A_W + COMBINE_MUL_B_W;
  localparam int unsigned COMBINE_RECIP_W = 48;
  localparam int unsigned COMBINE_EXP_W = 6;
  localparam int unsigned COMBINE_MAG_W = ESTIMATE_W + 1;
  localparam int unsigned COMBINE_ERROR_W = 25;
  localparam int unsigned COMBINE_SQUARE_W = 2 * (ESTIMATE_W - ESTIMATE_FRACTION);
  localparam int unsigned COMBINE_NORMAL_W = 17;
  localparam int unsigned COMBINE_CONJ_W = 18;

  // Steps of one combiner update
  typedef enum logic [5:0] {
    STEP_IDLE,
    STEP_LOAD,
    STEP_GAIN,
    STEP_GAIN_TAKE,
    STEP_POWER,
    STEP_POWER_TAKE,
    STEP_PHASOR_RECIP,
    STEP_PHASOR,
    STEP_PHASOR_TAKE,
    STEP_ERROR,
    STEP_ERROR_TAKE,
    STEP_UPDATE,
    STEP_PROJECT,
    STEP_PROJECT_TAKE,
    STEP_PULL,
    STEP_PULL_TAKE,
    STEP_ROTATE0,
    STEP_ROTATE0_TAKE,
    STEP_ROTATE1,
    STEP_ROTATE1_TAKE,
    STEP_SQUARE,
    STEP_SQUARE_TAKE,
    STEP_SNR,
    STEP_SNR_TAKE,
    STEP_AVERAGE,
    STEP_DECIDE,
    STEP_ANGLE,
    STEP_ANGLE_TAKE,
    STEP_UNIT_RECIP,
    STEP_UNIT,
    STEP_UNIT_TAKE,
    STEP_CONJ0,
    STEP_CONJ0_TAKE,
    STEP_CONJ1,
    STEP_CONJ1_TAKE,
    STEP_WEIGHT,
    STEP_WEIGHT_TAKE,
    STEP_NORMALISE,
    STEP_NORMALISE_TAKE,
    STEP_SHARE,
    STEP_SHARE_TAKE,
    STEP_WRITE,
    STEP_WAIT,
    STEP_WAIT_PRODUCT
  } combine_step_e;

  // Position of the leading one, zero for zero
  function automatic logic [COMBINE_EXP_W-1:0] leading_one(input logic [COMBINE_MAG_W-1:0] value);
    leading_one = '0;
    for (int bit_index = 0; bit_index < COMBINE_MAG_W; bit_index++) begin
      if (value[bit_index]) begin
        leading_one = COMBINE_EXP_W'(bit_index);
      end
    end
  endfunction

  // Loop gain shift plus a step, saturating at the largest shift
  function automatic logic [LOOP_GAIN_W-1:0] loop_gain_plus(input logic [LOOP_GAIN_W-1:0] gain,
                                                            input logic [LOOP_GAIN_W-1:0] step);
    logic [LOOP_GAIN_W:0] sum;
    sum = {1'b0, gain} + {1'b0, step};
    loop_gain_plus = sum[LOOP_GAIN_W] ? '1 : sum[LOOP_GAIN_W-1:0];
  endfunction

  localparam int unsigned OSCILLATOR_W = $bits(oscillator_t);
  localparam int unsigned SYMBOL_CTX_W = $bits(symbol_ctx_t);
  localparam int unsigned MOMENTS_W = $bits(moments_t);
  localparam int unsigned EVENT_COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned LANE1_CTX_W = $bits(lane1_ctx_t);
  localparam int unsigned WEIGHTS_W = $bits(weights_t);
  localparam int unsigned ESTIMATES_W = $bits(estimates_t);

  // Queued event
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [EPOCH_W-1:0]   epoch;
    logic [FRAME_W-1:0]   frame;
  } event_entry_t;

  // Es/N0 moment step
  typedef enum logic [1:0] {
    MOMENT_NONE   = 2'd0,
    MOMENT_HOLD   = 2'd1,
    MOMENT_START  = 2'd2,
    MOMENT_UPDATE = 2'd3
  } moment_action_e;

endpackage
