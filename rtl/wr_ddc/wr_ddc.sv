// Time-shared mixer and halfband cascade

module wr_ddc
  import wr_pkg::*;
  import wr_ddc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          wr_frame_if.ddc  frames,
          wr_token_if.sink tokens,
          wr_tap_if.source taps
);

  localparam int unsigned SEARCH_STAGE = 4;

  // Stages that compute on this input: the trailing ones of the count, up to the last stage run
  function automatic logic [2:0] computing_stages(input logic [COUNT_W-1:0] count,
                                                  input stage_t last);
    logic [2:0] ones;
    ones = 3'd7;
    for (int bit_index = 6; bit_index >= 0; bit_index--) begin
      if (!count[bit_index]) begin
        ones = 3'(bit_index);
      end
    end
    computing_stages = (ones < last) ? ones : last;
  endfunction

  // Stage that takes a non-computing input, or zero when the last stage run has computed
  function automatic stage_t taking_stage(input logic [COUNT_W-1:0] count, input stage_t last);
    logic [2:0] computing;
    computing = computing_stages(count, last);
    taking_stage = (computing < last) ? computing + 1'b1 : '0;
  endfunction

  // Engine clock
  logic                            engine_clk;
  logic                            gate_enable;

  // Frame stamps and B's presence by bank, and each antenna's gain at the tracking tap
  logic        [      STAMP_W-1:0] bank_stamp                [2];
  logic        [              1:0] bank_b_present;
  logic        [       GAIN_W-1:0] track_gain_a;
  logic        [       GAIN_W-1:0] track_gain_b;

  // Slot sequencing
  logic                            accept;
  logic                            slot_active;
  logic                            slot_last;
  logic        [      CYCLE_W-1:0] slot_cycle;
  logic        [      CYCLE_W-1:0] slot_end;
  token_t                          slot_token;
  logic                            clear;

  // Antenna of each lane
  logic                            lane0_b;
  logic                            combined;

  // Channel context
  logic                            control_en;
  logic                            control_we;
  control_t                        control_read;
  control_t                        control_write;
  logic        [        NCO_W-1:0] context_phase;
  logic        [      COUNT_W-1:0] context_count;
  logic                            context_primed;
  logic        [    PRESENT_W-1:0] context_present;
  logic        [        NCO_W-1:0] read_phase;
  logic        [      COUNT_W-1:0] read_count;
  logic                            read_primed;
  logic        [    PRESENT_W-1:0] read_present;

  // B's presence through the filters
  logic                            slot_b_present;
  logic        [    PRESENT_W-1:0] present_next;
  logic        [    PRESENT_W-1:0] slot_present;
  logic        [    PRESENT_W-1:0] tap_memory;

  // Stage plan
  stage_t                          tap_stage;
  stage_t                          last_stage;
  logic        [              2:0] finals;
  stage_t                          odd_stage;
  logic        [      CYCLE_W-1:0] chain_end;
  logic        [      CYCLE_W-1:0] partial_end;
  logic        [              2:0] odd_pairs;
  stage_t                          start_stage;
  logic        [      INDEX_W-1:0] start_index;

  // Mixers
  logic signed [CHAN_SAMPLE_W-1:0] mixer_in_i;
  logic signed [CHAN_SAMPLE_W-1:0] mixer_in_q;
  logic        [  PHASE_TOP_W-1:0] mixer_phase;
  logic signed [       SINE_W-1:0] nco_sine;
  logic signed [       SINE_W-1:0] nco_cosine;
  sample_t                         mixed;
  logic signed [CHAN_SAMPLE_W-1:0] lane1_mixer_in_i;
  logic signed [CHAN_SAMPLE_W-1:0] lane1_mixer_in_q;
  sample_t                         lane1_mixed;

  // Stage work started in the slot
  logic                            partial_start;
  logic                            chain_load;

  // Delay lines
  logic                            line_read_en;
  logic        [  WORD_ADDR_W-1:0] line_read_word;
  sample_t                         line_read_data;
  logic                            line_write_en;
  logic        [  WORD_ADDR_W-1:0] line_write_word;
  sample_t                         line_write_data;
  sample_t                         line_unused_data;
  logic                            lane1_line_read_en;
  logic        [  WORD_ADDR_W-1:0] lane1_line_read_word;
  sample_t                         lane1_line_read_data;
  logic                            lane1_line_write_en;
  logic        [  WORD_ADDR_W-1:0] lane1_line_write_word;
  sample_t                         lane1_line_write_data;
  sample_t                         lane1_line_unused_data;

  // Partial sums
  logic                            partial_read_en;
  stage_t                          partial_read_stage;
  partial_t                        partial_read_data;
  logic                            partial_write_en;
  stage_t                          partial_write_stage;
  partial_t                        partial_write_data;
  logic                            lane1_partial_read_en;
  stage_t                          lane1_partial_read_stage;
  partial_t                        lane1_partial_read_data;
  logic                            lane1_partial_write_en;
  stage_t                          lane1_partial_write_stage;
  partial_t                        lane1_partial_write_data;
  stage_t                          lane1_partial_stage;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads these.
  logic                            partial_busy;
  logic                            chain_busy;
  logic                            lane1_partial_busy;
  logic                            lane1_chain_busy;
  // verilator lint_on UNUSEDSIGNAL

  // Taps
  sample_t                         search_sample;
  sample_t                         track_sample;
  sample_t                         lane1_search_sample;
  sample_t                         lane1_track_sample;

  // Run the engine while a token waits, a slot runs or its tap pulse is out, and in reset
  assign gate_enable = !rst_n || tokens.valid || slot_active || taps.valid;

  wr_clkgate u_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .gclk       (engine_clk)
  );

  // Keep each frame's stamp and B's presence until its slots are done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_stamp[0]  <= '0;
      bank_stamp[1]  <= '0;
      bank_b_present <= '0;
    end else if (frames.done) begin
      bank_stamp[frames.bank]     <= frames.stamp;
      bank_b_present[frames.bank] <= frames.b_present;
    end
  end

  // Follow each antenna's AGC gain to the tracking tap
  wr_ddc_gain u_gain (
      .clk       (clk),
      .rst_n     (rst_n),
      .frame_done(frames.done),
      .frame     (frames.frame),
      .frame_gain(frames.gain),
      .tap_frame (slot_token.frame),
      .tap_rate  (slot_token.cfg.rate),
      .tap_gain  (track_gain_a)
  );

  wr_ddc_gain u_gain_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .frame_done(frames.done),
      .frame     (frames.frame),
      .frame_gain(frames.gain_b),
      .tap_frame (slot_token.frame),
      .tap_rate  (slot_token.cfg.rate),
      .tap_gain  (track_gain_b)
  );

  // Take a token when idle or in the last cycle of a slot
  assign slot_last    = slot_active && (slot_cycle == slot_end);
  assign tokens.ready = rst_n && (!slot_active || slot_last);
  assign accept       = tokens.valid && tokens.ready;

  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      slot_active <= 1'b0;
      slot_cycle  <= '0;
      slot_token  <= '0;
    end else if (accept) begin
      slot_active <= 1'b1;
      slot_cycle  <= '0;
      slot_token  <= tokens.token;
    end else if (slot_active) begin
      slot_active <= !slot_last;
      slot_cycle  <= slot_cycle + 1'b1;
    end
  end

  // Read the channel sample in the first cycle
  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      frames.rd_en      <= 1'b0;
      frames.rd_bank    <= 1'b0;
      frames.rd_channel <= '0;
    end else begin
      frames.rd_en <= accept;
      if (accept) begin
        frames.rd_bank    <= tokens.token.bank;
        frames.rd_channel <= tokens.token.channel;
      end
    end
  end

  // Read the context in the first cycle and write it back in the third
  assign control_en = slot_active && (slot_cycle == '0 || slot_cycle == CYCLE_W'(WRITE_BACK_CYCLE));
  assign control_we = slot_active && (slot_cycle == CYCLE_W'(WRITE_BACK_CYCLE));

  wr_ram_1p #(
      .WIDTH(CONTROL_W),
      .DEPTH(NUM_CHANNELS)
  ) u_control_ram (
      .clk  (engine_clk),
      .en   (control_en),
      .we   (control_we),
      .addr (slot_token.channel),
      .wdata(control_write),
      .wmask({CONTROL_W{1'b1}}),
      .rdata(control_read)
  );

  // Start from zero phase and empty delay lines on the first slot in SEARCH or TIMING
  assign clear = slot_token.first
      && (slot_token.state == ST_SEARCH || slot_token.state == ST_TIMING);

  // Lane 0 takes B alone in the B setting; lane 1 runs only for combined channels
  assign lane0_b = (slot_token.cfg.antenna == ANTENNA_B);
  assign combined = (slot_token.cfg.antenna == ANTENNA_COMBINED);

  assign read_phase = clear ? '0 : control_read.phase;
  assign read_count = clear ? '0 : control_read.count;
  assign read_primed = clear ? 1'b0 : control_read.primed;

  // A clear makes every older input read as zero, so B's earlier outages no longer count
  assign read_present = clear ? '1 : control_read.present;

  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      context_phase   <= '0;
      context_count   <= '0;
      context_primed  <= 1'b0;
      context_present <= '0;
    end else if (slot_active && slot_cycle == CYCLE_W'(CONTEXT_CYCLE)) begin
      context_phase   <= read_phase;
      context_count   <= read_count;
      context_primed  <= read_primed;
      context_present <= read_present;
    end
  end

  // Count the slots since B was last absent, in every setting
  assign slot_b_present = bank_b_present[slot_token.bank];

  always_comb begin
    present_next = '0;
    if (slot_b_present) begin
      present_next = (&context_present) ? context_present : context_present + 1'b1;
    end
  end

  assign control_write.phase = context_phase + slot_token.nco_word;
  assign control_write.present = present_next;
  assign control_write.count = context_count + 1'b1;
  assign control_write.primed = context_primed || (&context_count);

  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      slot_present <= '0;
    end else if (slot_active && slot_cycle == CYCLE_W'(WRITE_BACK_CYCLE)) begin
      slot_present <= present_next;
    end
  end

  // Take B in a tap only once every input that reaches the tap came from B
  assign tap_memory = (slot_token.state == ST_SEARCH) ? SEARCH_MEMORY
                                                      : track_memory(slot_token.cfg.rate);

  // Stage 1 computes on odd counts, stage s when the low s bits are all ones
  assign tap_stage = track_stage(slot_token.cfg.rate);
  assign last_stage = (tap_stage > stage_t'(SEARCH_STAGE)) ? tap_stage : stage_t'(SEARCH_STAGE);
  assign finals = computing_stages(context_count, last_stage);
  assign odd_stage = taking_stage(context_count, last_stage);

  // Plan the partial sum from the context as it is read, so that its reads start a cycle earlier
  assign start_stage = taking_stage(read_count, last_stage);
  assign start_index = INDEX_W'(read_count >> start_stage);

  // End the slot after the last stage output, odd-sample write or partial write
  assign chain_end = CYCLE_W'({finals, 1'b0}) + CYCLE_W'(finals) + CYCLE_W'(CHAIN_START);
  assign odd_pairs = wr_ddc_tables_pkg::stage_pairs(odd_stage);
  assign partial_end = (odd_stage != '0) ? CYCLE_W'({odd_pairs, 1'b0}) + CYCLE_W'(PARTIAL_END) : '0;
  assign slot_end = (chain_end > partial_end) ? chain_end : partial_end;

  // Mix both lanes with the channel's one NCO phase
  always_ff @(posedge engine_clk) begin
    if (slot_active && slot_cycle == CYCLE_W'(CONTEXT_CYCLE)) begin
      mixer_in_i  <= lane0_b ? frames.rd_i_b : frames.rd_i;
      mixer_in_q  <= lane0_b ? frames.rd_q_b : frames.rd_q;
      mixer_phase <= read_phase[NCO_W-1-:PHASE_TOP_W];
    end
  end

  always_ff @(posedge engine_clk) begin
    if (slot_active && slot_cycle == CYCLE_W'(CONTEXT_CYCLE) && combined) begin
      lane1_mixer_in_i <= frames.rd_i_b;
      lane1_mixer_in_q <= frames.rd_q_b;
    end
  end

  // Look up the NCO once for both lanes; each mixer holds its own copy of sine and cosine
  wr_ddc_nco u_nco (
      .phase (mixer_phase),
      .sine  (nco_sine),
      .cosine(nco_cosine)
  );

  wr_ddc_mixer u_mixer (
      .clk       (engine_clk),
      .enable    (1'b1),
      .in_i      (mixer_in_i),
      .in_q      (mixer_in_q),
      .nco_sine  (nco_sine),
      .nco_cosine(nco_cosine),
      .mixed     (mixed)
  );

  wr_ddc_mixer u_lane1_mixer (
      .clk       (engine_clk),
      .enable    (combined),
      .in_i      (lane1_mixer_in_i),
      .in_q      (lane1_mixer_in_q),
      .nco_sine  (nco_sine),
      .nco_cosine(nco_cosine),
      .mixed     (lane1_mixed)
  );

  assign partial_start = slot_active && slot_cycle == CYCLE_W'(PARTIAL_START) && start_stage != '0;
  assign chain_load    = slot_active && slot_cycle == CYCLE_W'(CHAIN_START - 1);

  // Form the partial sum of the stage that takes a non-computing sample
  wr_ddc_partial u_partial (
      .clk         (engine_clk),
      .rst_n       (rst_n),
      .start       (partial_start),
      .stage       (start_stage),
      .index       (start_index),
      .primed      (read_primed),
      .read_en     (line_read_en),
      .read_address(line_read_word),
      .read_data   (line_read_data),
      .write_en    (partial_write_en),
      .write_stage (partial_write_stage),
      .write_data  (partial_write_data),
      .busy        (partial_busy)
  );

  // Run the computing stages in order
  wr_ddc_chain u_chain (
      .clk          (engine_clk),
      .rst_n        (rst_n),
      .load         (chain_load),
      .mixed        (mixed),
      .finals       (finals),
      .odd_stage    (odd_stage),
      .track_stage  (tap_stage),
      .count        (context_count),
      .write_en     (line_write_en),
      .write_address(line_write_word),
      .write_data   (line_write_data),
      .read_en      (partial_read_en),
      .read_stage   (partial_read_stage),
      .read_data    (partial_read_data),
      .search_sample(search_sample),
      .track_sample (track_sample),
      .busy         (chain_busy)
  );

  // Delay lines, 64 words per channel; the wrapper builds the array from dual-port banks
  wr_ram_2p #(
      .WIDTH($bits(sample_t)),
      .DEPTH(2 ** SAMPLE_ADDR_W)
  ) u_line_ram (
      .clk    (engine_clk),
      .a_en   (line_read_en),
      .a_we   (1'b0),
      .a_addr ({slot_token.channel, line_read_word}),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(line_read_data),
      .b_en   (line_write_en),
      .b_we   (1'b1),
      .b_addr ({slot_token.channel, line_write_word}),
      .b_wdata(line_write_data),
      .b_wmask({$bits(sample_t) {1'b1}}),
      .b_rdata(line_unused_data)
  );

  // Partial sums, one word per channel and stage
  wr_ram_1p #(
      .WIDTH($bits(partial_t)),
      .DEPTH(2 ** PARTIAL_ADDR_W)
  ) u_partial_ram (
      .clk  (engine_clk),
      .en   (partial_read_en || partial_write_en),
      .we   (partial_write_en),
      .addr ({slot_token.channel, partial_write_en ? partial_write_stage : partial_read_stage}),
      .wdata(partial_write_data),
      .wmask({$bits(partial_t){1'b1}}),
      .rdata(partial_read_data)
  );

  // Run lane 1 in lockstep with lane 0, from the same plan and context
  wr_ddc_partial u_lane1_partial (
      .clk         (engine_clk),
      .rst_n       (rst_n),
      .start       (partial_start && combined),
      .stage       (start_stage),
      .index       (start_index),
      .primed      (read_primed),
      .read_en     (lane1_line_read_en),
      .read_address(lane1_line_read_word),
      .read_data   (lane1_line_read_data),
      .write_en    (lane1_partial_write_en),
      .write_stage (lane1_partial_write_stage),
      .write_data  (lane1_partial_write_data),
      .busy        (lane1_partial_busy)
  );

  wr_ddc_chain u_lane1_chain (
      .clk          (engine_clk),
      .rst_n        (rst_n),
      .load         (chain_load && combined),
      .mixed        (lane1_mixed),
      .finals       (finals),
      .odd_stage    (odd_stage),
      .track_stage  (tap_stage),
      .count        (context_count),
      .write_en     (lane1_line_write_en),
      .write_address(lane1_line_write_word),
      .write_data   (lane1_line_write_data),
      .read_en      (lane1_partial_read_en),
      .read_stage   (lane1_partial_read_stage),
      .read_data    (lane1_partial_read_data),
      .search_sample(lane1_search_sample),
      .track_sample (lane1_track_sample),
      .busy         (lane1_chain_busy)
  );

  wr_ram_2p #(
      .WIDTH($bits(sample_t)),
      .DEPTH(2 ** SAMPLE_ADDR_W)
  ) u_lane1_line_ram (
      .clk    (engine_clk),
      .a_en   (lane1_line_read_en),
      .a_we   (1'b0),
      .a_addr ({slot_token.channel, lane1_line_read_word}),
      .a_wdata('0),
      .a_wmask('0),
      .a_rdata(lane1_line_read_data),
      .b_en   (lane1_line_write_en),
      .b_we   (1'b1),
      .b_addr ({slot_token.channel, lane1_line_write_word}),
      .b_wdata(lane1_line_write_data),
      .b_wmask({$bits(sample_t) {1'b1}}),
      .b_rdata(lane1_line_unused_data)
  );

  assign lane1_partial_stage = lane1_partial_write_en ? lane1_partial_write_stage
                                                      : lane1_partial_read_stage;

  wr_ram_1p #(
      .WIDTH($bits(partial_t)),
      .DEPTH(2 ** PARTIAL_ADDR_W)
  ) u_lane1_partial_ram (
      .clk  (engine_clk),
      .en   (lane1_partial_read_en || lane1_partial_write_en),
      .we   (lane1_partial_write_en),
      .addr ({slot_token.channel, lane1_partial_stage}),
      .wdata(lane1_partial_write_data),
      .wmask({$bits(partial_t){1'b1}}),
      .rdata(lane1_partial_read_data)
  );

  // Send the slot result
  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      taps.valid        <= 1'b0;
      taps.token        <= '0;
      taps.stamp        <= '0;
      taps.gain         <= GAIN_RESET;
      taps.search_valid <= 1'b0;
      taps.search_i     <= '0;
      taps.search_q     <= '0;
      taps.track_valid  <= 1'b0;
      taps.track_i      <= '0;
      taps.track_q      <= '0;
      taps.lane1_valid  <= 1'b0;
    end else begin
      taps.valid <= slot_last;
      if (slot_last) begin
        taps.token        <= slot_token;
        taps.stamp        <= bank_stamp[slot_token.bank];
        taps.gain         <= lane0_b ? track_gain_b : track_gain_a;
        taps.lane1_valid  <= combined && (slot_present > tap_memory);
        taps.search_valid <= (finals >= 3'(SEARCH_STAGE));
        taps.search_i     <= search_sample.i;
        taps.search_q     <= search_sample.q;
        taps.track_valid  <= (finals >= tap_stage);
        taps.track_i      <= track_sample.i;
        taps.track_q      <= track_sample.q;
      end
    end
  end

  // Lane 1's taps change only in combined slots
  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      taps.lane1_gain     <= GAIN_RESET;
      taps.lane1_search_i <= '0;
      taps.lane1_search_q <= '0;
      taps.lane1_track_i  <= '0;
      taps.lane1_track_q  <= '0;
    end else if (slot_last && combined) begin
      taps.lane1_gain     <= track_gain_b;
      taps.lane1_search_i <= lane1_search_sample.i;
      taps.lane1_search_q <= lane1_search_sample.q;
      taps.lane1_track_i  <= lane1_track_sample.i;
      taps.lane1_track_q  <= lane1_track_sample.q;
    end
  end

endmodule
