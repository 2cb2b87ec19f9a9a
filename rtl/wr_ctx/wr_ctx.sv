// Channel control and scheduler

module wr_ctx
  import wr_pkg::*;
#(
    parameter int unsigned CHANNELS = NUM_CHANNELS
) (
    input logic         clk,
    input logic         rst_n,
    wr_frame_if.sched   frames,
    wr_token_if.source  tokens,
    wr_detect_if.sink   detections,
    wr_event_if.sink    tsrch_events,
    wr_event_if.sink    trk_events,
    wr_event_if.sink    fsync_events,
    wr_event_if.sink    vit_events,
    wr_record_if.source records,
    wr_host_if.ctx      host
);
endmodule
