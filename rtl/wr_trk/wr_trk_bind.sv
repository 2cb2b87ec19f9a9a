// Tracker checker bind

bind wr_trk wr_trk_checker #(
    .DEPTH(11)
) u_trk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tap_accept(tap_accept),
    .tap_channel(taps.token.channel),
    .stage_valid({
      s11_valid,
      s10_valid,
      s9_valid,
      s8_valid,
      s7_valid,
      s6_valid,
      s5_valid,
      s4_valid,
      s3_valid,
      s2_valid,
      s1_valid
    }),
    .stage_channel(
    '{
        s1_tag.channel,
        s2_tag.channel,
        s3_tag.channel,
        s4_tag.channel,
        s5_tag.channel,
        s6_tag.channel,
        s7_tag.channel,
        s8_tag.channel,
        s9_tag.channel,
        s10_tag.channel,
        s11_channel
    }
    ),
    .event_push(event_push),
    .event_ready(event_ready),
    .events_valid(events.valid),
    .events_ready(events.ready),
    .events_word(events.event_word),
    .symbols_valid(symbols.valid),
    .symbol(symbols.symbol)
);
