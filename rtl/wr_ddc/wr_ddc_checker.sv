// DDC assertions

module wr_ddc_checker
  import wr_pkg::*;
  import wr_ddc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 gate_enable,
    input logic                 frames_done,
    input logic                 frames_bank,
    input logic   [FRAME_W-1:0] frames_frame,
    input logic                 tokens_valid,
    input logic                 tokens_ready,
    input token_t               tokens_token,
    input logic                 taps_valid,
    input logic                 taps_bank,
    input logic                 slot_active,
    input logic   [CYCLE_W-1:0] slot_cycle,
    input logic                 partial_busy,
    input logic                 chain_busy,
    input logic                 partial_read_en,
    input logic                 partial_write_en,
    input logic   [  ACC_W-1:0] partial_rounded_i,
    input logic   [  ACC_W-1:0] partial_rounded_q,
    input logic   [        1:0] slot_antenna,
    input logic                 lane1_busy,
    input logic   [        1:0] taps_antenna,
    input logic                 taps_lane1_valid,
    input logic                 taps_b_present
);

  localparam int unsigned FRAME_BUDGET = 1100;
  localparam int unsigned TIME_W = 32;

  logic [ TIME_W-1:0] now;
  logic [FRAME_W-1:0] bank_frame     [2];
  logic [FRAME_W-1:0] expected_frame;
  logic [ TIME_W-1:0] done_time      [2];
  logic [        1:0] in_flight;

  // Count cycles and note when each bank's frame was announced
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now          <= '0;
      done_time[0] <= '0;
      done_time[1] <= '0;
    end else begin
      now <= now + 1'b1;
      if (frames_done) begin
        done_time[frames_bank] <= now;
      end
    end
  end

  // Note each bank's frame number
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_frame[0] <= '0;
      bank_frame[1] <= '0;
    end else if (frames_done) begin
      bank_frame[frames_bank] <= frames_frame;
    end
  end

  assign expected_frame = (frames_done && frames_bank == tokens_token.bank)
      ? frames_frame : bank_frame[tokens_token.bank];

  // Count slots between the token and its tap pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 2'(tokens_valid && tokens_ready) - 2'(taps_valid);
    end
  end

  // Check the layout against the generated stage lengths
  initial begin
    for (int stage = 1; stage <= 7; stage++) begin
      a_even_fits :
      assert (int'(even_mask(
          stage_t'(stage)
      )) + 1 >= 2 * int'(wr_ddc_tables_pkg::stage_pairs(
          stage_t'(stage)
      )) + 1)
      else $error("%m: even delay line of stage %0d too short", stage);
      a_odd_fits :
      assert (int'(odd_mask(
          stage_t'(stage)
      )) + 1 >= int'(wr_ddc_tables_pkg::stage_pairs(
          stage_t'(stage)
      )))
      else $error("%m: odd delay line of stage %0d too short", stage);
    end
  end

  // Take no token in reset
  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tokens_ready)
  else $error("%m: ready in reset");

  // Send no tap pulse after a reset cycle
  a_no_tap_in_reset :
  assert property (@(posedge clk) !rst_n |=> !taps_valid)
  else $error("%m: tap pulse in reset");

  // Expect a held token from the scheduler
  a_token_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tokens_valid && !tokens_ready |=> tokens_valid && $stable(
      tokens_token
  ))
  else $error("%m: token changed while waiting");

  // Expect no token of an OFF channel
  a_token_not_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      tokens_valid |-> tokens_token.state != ST_OFF)
  else $error("%m: token for an OFF channel");

  // Expect a token for the frame its bank holds
  a_token_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      tokens_valid && tokens_ready |-> tokens_token.frame == expected_frame)
  else $error("%m: token names frame %0d, bank holds %0d", tokens_token.frame, expected_frame);

  // Clock the engine whenever it has work and throughout reset
  a_gate_open :
  assert property (@(posedge clk)
      (!rst_n || tokens_valid || slot_active || taps_valid) |-> gate_enable)
  else $error("%m: engine clock gated with work pending");

  // Finish every slot within its budget
  a_slot_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_active |-> slot_cycle < CYCLE_W'(SLOT_CYCLES))
  else $error("%m: slot longer than %0d cycles", SLOT_CYCLES);

  // End each frame's slots within the frame budget
  a_frame_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps_valid |-> (now - done_time[taps_bank]) <= TIME_W'(FRAME_BUDGET))
  else $error("%m: slot ended %0d cycles after its frame", now - done_time[taps_bank]);

  // Pulse once per slot, one cycle long, with at most one further slot started
  a_tap_single :
  assert property (@(posedge clk) disable iff (!rst_n) taps_valid |=> !taps_valid)
  else $error("%m: tap pulse longer than a cycle");

  a_tap_matches_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      (taps_valid |-> in_flight != '0) and (in_flight <= 2'd2))
  else $error("%m: tap pulses and tokens out of step");

  // Finish the stage work inside the slot
  a_units_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_active |-> !partial_busy && !chain_busy)
  else $error("%m: stage work outside a slot");

  // Keep the partial sum port to one access a cycle, and every partial inside its word
  a_partial_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(partial_read_en && partial_write_en))
  else $error("%m: partial read and write in one cycle");

  a_partial_fits :
  assert property (@(posedge clk) disable iff (!rst_n) partial_write_en |-> ($signed(
      partial_rounded_i
  ) == ACC_W'($signed(
      partial_rounded_i[PARTIAL_W-1:0]
  ))) && ($signed(
      partial_rounded_q
  ) == ACC_W'($signed(
      partial_rounded_q[PARTIAL_W-1:0]
  ))))
  else $error("%m: partial sum overflows its word");

  // Keep lane 1 still outside combined slots
  a_lane1_combined_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane1_busy |-> slot_active && (slot_antenna == ANTENNA_COMBINED))
  else $error("%m: lane 1 busy in a slot of antenna setting %0d", slot_antenna);

  a_lane1_valid_combined :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps_valid && taps_lane1_valid |-> (taps_antenna == ANTENNA_COMBINED))
  else $error("%m: lane1_valid in a slot of antenna setting %0d", taps_antenna);

  a_lane1_valid_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps_valid && taps_lane1_valid |-> taps_b_present)
  else $error("%m: lane1_valid in a slot whose frame had B absent");

  // Cover points
  c_combined_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      taps_valid && (taps_antenna == ANTENNA_COMBINED));

  c_b_setting_slot :
  cover property (@(posedge clk) disable iff (!rst_n) taps_valid && (taps_antenna == ANTENNA_B));

  c_lane1_absent :
  cover property (@(posedge clk) disable iff (!rst_n)
      taps_valid && (taps_antenna == ANTENNA_COMBINED) && !taps_lane1_valid);

endmodule
