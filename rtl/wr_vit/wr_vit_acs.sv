// Viterbi forward pass

module wr_vit_acs
  import wr_pkg::*;
#(
    parameter int unsigned STATE_W    = 6,
    parameter int unsigned WORD_W     = 9,
    parameter int unsigned BUFFER_W   = 32,
    parameter int unsigned SURVIVOR_W = 11
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                 start,
    input  logic [   STEP_W-1:0] steps,
    input  logic [CHANNEL_W-1:0] channel,
    input  logic                 find_best,
    output logic                 done,
    output logic [  STATE_W-1:0] best_state,

    // Soft buffer reads
    output logic                 rd_en,
    output logic [CHANNEL_W-1:0] rd_channel,
    output logic [   WORD_W-1:0] rd_word,
    input  logic                 rd_valid,
    input  logic [ BUFFER_W-1:0] rd_data,

    // Survivor writes
    output logic                    survivor_we,
    output logic [  SURVIVOR_W-1:0] survivor_addr,
    output logic [(1<<STATE_W)-1:0] survivor_wdata,

    // Prefetch fault, read by the bound checker
    output logic underrun
);

  localparam int unsigned STATES = 1 << STATE_W;
  localparam int unsigned HALF = STATES / 2;
  localparam int unsigned ACS_LANES = 8;
  localparam int unsigned PHASES = HALF / ACS_LANES;
  localparam int unsigned PHASE_W = $clog2(PHASES);
  localparam int unsigned LANE_W = $clog2(ACS_LANES);
  localparam int unsigned BEST_ROUNDS = STATES / ACS_LANES;
  localparam int unsigned METRIC_W = 10;
  localparam int unsigned BRANCH_W = 6;
  localparam int unsigned PAIR_W = 2;
  localparam int unsigned PAIR_BITS = PAIR_W * SOFT_W;
  localparam int unsigned WORD_STEPS = BUFFER_W / PAIR_BITS;
  localparam int unsigned WORD_STEP_W = $clog2(WORD_STEPS);
  localparam logic [WORD_STEP_W-1:0] LAST_WORD_STEP = WORD_STEP_W'(WORD_STEPS - 1);
  localparam logic [SOFT_W:0] COST_SPAN = (SOFT_W + 1)'(16);
  localparam logic [METRIC_W-1:0] UNREACHED = METRIC_W'(256);
  localparam logic [STATE_W:0] G1 = 7'o171;
  localparam logic [STATE_W:0] G2 = 7'o133;

  typedef enum logic [2:0] {
    AC_IDLE  = 3'd0,
    AC_PRIME = 3'd1,
    AC_RUN   = 3'd2,
    AC_BEST  = 3'd3,
    AC_DONE  = 3'd4
  } acs_state_e;

  // Encoder output pair {G1, G2} for a state and input bit
  function automatic logic [PAIR_W-1:0] code_pair(input logic [STATE_W-1:0] state,
                                                  input logic bit_in);
    return {^({bit_in, state} & G1), ^({bit_in, state} & G2)};
  endfunction

  // Correlation loss of soft symbol y, offset to stay positive (8 + y for bit 1, 8 - y for bit 0)
  function automatic logic [SOFT_W:0] cost_one(input logic [SOFT_W-1:0] soft_value);
    return {1'b0, ~soft_value[SOFT_W-1], soft_value[SOFT_W-2:0]};
  endfunction

  // Modular metric compare, valid while the spread stays under half the range
  function automatic logic metric_less(input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b);
    logic [METRIC_W-1:0] difference;
    difference = a - b;
    return difference[METRIC_W-1];
  endfunction

  acs_state_e                      state;
  logic       [        STEP_W-1:0] step;
  logic       [       PHASE_W-1:0] phase;
  logic       [        STEP_W-1:0] last_step;
  logic       [        WORD_W-1:0] words_total;
  logic       [        WORD_W-1:0] words_requested;
  logic                            read_in_flight;
  logic                            best_wanted;

  // Prefetched soft words, head first
  logic       [      BUFFER_W-1:0] word_head;
  logic       [      BUFFER_W-1:0] word_next;
  logic                            head_valid;
  logic                            next_valid;
  logic                            word_pop;
  logic                            word_push;
  logic                            head_kept;

  // Metrics and decisions
  logic       [      BRANCH_W-1:0] branch_metric      [1<<PAIR_W];
  logic       [      BRANCH_W-1:0] branch_next        [1<<PAIR_W];
  logic       [      BUFFER_W-1:0] branch_word;
  logic       [   WORD_STEP_W-1:0] branch_pair;
  logic       [      METRIC_W-1:0] metric_old         [   STATES];
  logic       [      METRIC_W-1:0] metric_low         [     HALF];
  logic       [      METRIC_W-1:0] metric_high        [     HALF];
  logic       [      METRIC_W-1:0] lane_low           [ACS_LANES];
  logic       [      METRIC_W-1:0] lane_high          [ACS_LANES];
  logic       [     ACS_LANES-1:0] lane_low_pick;
  logic       [     ACS_LANES-1:0] lane_high_pick;
  logic       [HALF-ACS_LANES-1:0] decision_low;
  logic       [HALF-ACS_LANES-1:0] decision_high;
  logic       [          HALF-1:0] decision_low_full;
  logic       [          HALF-1:0] decision_high_full;
  logic                            step_end;
  logic                            last_step_end;

  // Best-state search
  logic       [         PHASE_W:0] best_round;
  logic       [      METRIC_W-1:0] best_metric;
  logic       [      METRIC_W-1:0] round_metric;
  logic       [        LANE_W-1:0] round_lane;
  logic                            round_valid;
  logic                            round_first;
  logic       [      METRIC_W-1:0] round_metric_q;
  logic       [       STATE_W-1:0] round_state;

  assign step_end = (state == AC_RUN) && (phase == PHASE_W'(PHASES - 1));
  assign last_step_end = step_end && (step == last_step);

  // Fetch soft words, one read in flight
  assign rd_en      = (state inside {AC_PRIME, AC_RUN}) && !read_in_flight
      && (words_requested != words_total) && !(head_valid && next_valid);
  assign rd_channel = channel;
  assign rd_word = words_requested;

  assign word_pop = step_end && (step[WORD_STEP_W-1:0] == LAST_WORD_STEP);
  assign word_push = rd_valid && read_in_flight;
  assign head_kept = word_pop ? next_valid : head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_in_flight  <= 1'b0;
      words_requested <= '0;
      head_valid      <= 1'b0;
      next_valid      <= 1'b0;
    end else if (start) begin
      read_in_flight  <= 1'b0;
      words_requested <= '0;
      head_valid      <= 1'b0;
      next_valid      <= 1'b0;
    end else begin
      if (rd_en) begin
        read_in_flight  <= 1'b1;
        words_requested <= words_requested + 1'b1;
      end else if (word_push) begin
        read_in_flight <= 1'b0;
      end
      head_valid <= head_kept || word_push;
      next_valid <= (word_pop ? 1'b0 : next_valid) || (word_push && head_kept);
    end
  end

  always_ff @(posedge clk) begin
    if (word_pop) begin
      word_head <= word_next;
    end
    if (word_push && !head_kept) begin
      word_head <= rd_data;
    end
    if (word_push && head_kept) begin
      word_next <= rd_data;
    end
  end

  // A step that opens a new word reads the next one
  always_comb begin
    if (state == AC_PRIME) begin
      branch_word = word_head;
      branch_pair = '0;
    end else begin
      branch_word = (step[WORD_STEP_W-1:0] == LAST_WORD_STEP) ? word_next : word_head;
      branch_pair = step[WORD_STEP_W-1:0] + 1'b1;
    end
    underrun = step_end && !last_step_end && (step[WORD_STEP_W-1:0] == LAST_WORD_STEP)
        && !next_valid;
  end

  // Branch metrics for the coming step
  always_comb begin
    logic [SOFT_W-1:0] first_symbol;
    logic [SOFT_W-1:0] second_symbol;
    logic [SOFT_W:0] first_cost[2];
    logic [SOFT_W:0] second_cost[2];

    first_symbol   = branch_word[PAIR_BITS*branch_pair+:SOFT_W];
    second_symbol  = branch_word[PAIR_BITS*branch_pair+SOFT_W+:SOFT_W];
    first_cost[1]  = cost_one(first_symbol);
    first_cost[0]  = COST_SPAN - first_cost[1];
    second_cost[1] = cost_one(second_symbol);
    second_cost[0] = COST_SPAN - second_cost[1];
    for (int p = 0; p < (1 << PAIR_W); p++) begin
      branch_next[p] = BRANCH_W'(first_cost[p[1]]) + BRANCH_W'(second_cost[p[0]]);
    end
  end

  // Butterflies k = 8 x phase + lane, from states 2k and 2k + 1 to k and k + 32
  always_comb begin
    for (int lane = 0; lane < ACS_LANES; lane++) begin
      logic [ STATE_W-1:0] from_state;
      logic [  PAIR_W-1:0] pair;
      logic [METRIC_W-1:0] even_same;
      logic [METRIC_W-1:0] odd_flip;
      logic [METRIC_W-1:0] even_flip;
      logic [METRIC_W-1:0] odd_same;

      from_state           = {phase, LANE_W'(lane), 1'b0};
      pair                 = code_pair(from_state, 1'b0);
      even_same            = metric_old[2*lane] + METRIC_W'(branch_metric[pair]);
      odd_flip             = metric_old[2*lane+1] + METRIC_W'(branch_metric[~pair]);
      even_flip            = metric_old[2*lane] + METRIC_W'(branch_metric[~pair]);
      odd_same             = metric_old[2*lane+1] + METRIC_W'(branch_metric[pair]);

      // Ties keep the even predecessor
      lane_low_pick[lane]  = metric_less(odd_flip, even_same);
      lane_high_pick[lane] = metric_less(odd_same, even_flip);
      lane_low[lane]       = lane_low_pick[lane] ? odd_flip : even_same;
      lane_high[lane]      = lane_high_pick[lane] ? odd_same : even_flip;
    end
    decision_low_full  = {lane_low_pick, decision_low};
    decision_high_full = {lane_high_pick, decision_high};
  end

  // Smallest metric of the lowest eight states, lowest index on a tie
  always_comb begin
    logic [METRIC_W-1:0] level_metric[ACS_LANES];
    logic [  LANE_W-1:0] level_lane  [ACS_LANES];

    for (int lane = 0; lane < ACS_LANES; lane++) begin
      level_metric[lane] = metric_old[lane];
      level_lane[lane]   = LANE_W'(lane);
    end
    for (int width = ACS_LANES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        if (metric_less(level_metric[2*i+1], level_metric[2*i])) begin
          level_metric[i] = level_metric[2*i+1];
          level_lane[i]   = level_lane[2*i+1];
        end else begin
          level_metric[i] = level_metric[2*i];
          level_lane[i]   = level_lane[2*i];
        end
      end
    end
    round_metric = level_metric[0];
    round_lane   = level_lane[0];
  end

  // Sequence the job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= AC_IDLE;
      step       <= '0;
      phase      <= '0;
      best_round <= '0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        AC_IDLE: begin
          if (start) begin
            state <= AC_PRIME;
          end
        end
        AC_PRIME: begin
          step  <= '0;
          phase <= '0;
          if (head_valid) begin
            state <= AC_RUN;
          end
        end
        AC_RUN: begin
          phase <= phase + 1'b1;
          if (step_end) begin
            step <= step + 1'b1;
            if (last_step_end) begin
              best_round <= '0;
              state      <= best_wanted ? AC_BEST : AC_DONE;
            end
          end
        end
        AC_BEST: begin
          best_round <= best_round + 1'b1;
          if (best_round == (PHASE_W + 1)'(BEST_ROUNDS - 1)) begin
            state <= AC_DONE;
          end
        end
        default: begin
          done  <= 1'b1;
          state <= AC_IDLE;
        end
      endcase
    end
  end

  // Latch the job
  always_ff @(posedge clk) begin
    if (start) begin
      last_step   <= steps - 1'b1;
      words_total <= WORD_W'((steps + STEP_W'(WORD_STEPS - 1)) >> WORD_STEP_W);
      best_wanted <= find_best;
    end
  end

  // Branch metrics, loaded once a step
  always_ff @(posedge clk) begin
    if ((state == AC_PRIME) || step_end) begin
      for (int p = 0; p < (1 << PAIR_W); p++) begin
        branch_metric[p] <= branch_next[p];
      end
    end
  end

  // Path metrics: shift the old set through the lanes, collect the new set
  always_ff @(posedge clk) begin
    if (state == AC_PRIME) begin
      metric_old[0] <= '0;
      for (int s = 1; s < STATES; s++) begin
        metric_old[s] <= UNREACHED;
      end
    end else if (step_end) begin
      for (int s = 0; s < HALF - ACS_LANES; s++) begin
        metric_old[s]      <= metric_low[s+ACS_LANES];
        metric_old[HALF+s] <= metric_high[s+ACS_LANES];
      end
      for (int lane = 0; lane < ACS_LANES; lane++) begin
        metric_old[HALF-ACS_LANES+lane]   <= lane_low[lane];
        metric_old[STATES-ACS_LANES+lane] <= lane_high[lane];
      end
    end else if (state == AC_RUN) begin
      for (int s = 0; s < STATES - 2 * ACS_LANES; s++) begin
        metric_old[s] <= metric_old[s+2*ACS_LANES];
      end
    end else if (state == AC_BEST) begin
      for (int s = 0; s < STATES - ACS_LANES; s++) begin
        metric_old[s] <= metric_old[s+ACS_LANES];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == AC_RUN) begin
      for (int s = 0; s < HALF - ACS_LANES; s++) begin
        metric_low[s]  <= metric_low[s+ACS_LANES];
        metric_high[s] <= metric_high[s+ACS_LANES];
      end
      for (int lane = 0; lane < ACS_LANES; lane++) begin
        metric_low[HALF-ACS_LANES+lane]  <= lane_low[lane];
        metric_high[HALF-ACS_LANES+lane] <= lane_high[lane];
      end
      decision_low  <= decision_low_full[HALF-1:ACS_LANES];
      decision_high <= decision_high_full[HALF-1:ACS_LANES];
    end
  end

  // Register each round's winner; the last one is compared while the sequencer is in AC_DONE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_valid <= 1'b0;
    end else begin
      round_valid <= (state == AC_BEST);
    end
  end

  always_ff @(posedge clk) begin
    round_first    <= (best_round == '0);
    round_metric_q <= round_metric;
    round_state    <= {best_round[PHASE_W:0], round_lane};
  end

  // Keep the best state over the eight rounds
  always_ff @(posedge clk) begin
    if (round_valid) begin
      if (round_first || metric_less(round_metric_q, best_metric)) begin
        best_metric <= round_metric_q;
        best_state  <= round_state;
      end
    end
  end

  // One survivor word a step
  assign survivor_we    = step_end;
  assign survivor_addr  = SURVIVOR_W'(step);
  assign survivor_wdata = {decision_high_full, decision_low_full};

endmodule
