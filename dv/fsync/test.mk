# wr_fsync unit tests

# Sync in both polarities, at and past the tolerance, no sync, on all channels at once
TESTS += fsync_sync
fsync_sync_TOP     := tb_fsync
fsync_sync_F       := dv/fsync/tb_fsync.f
fsync_sync_CPP     := dv/fsync/test_fsync.cpp
fsync_sync_ARGS    := +seed=1 +test=sync
fsync_sync_TIMEOUT := 300

# Frames with header and frame jobs, buffer contents, busy buffers, aborts, backpressure
TESTS += fsync_frame
fsync_frame_TOP     := tb_fsync
fsync_frame_F       := dv/fsync/tb_fsync.f
fsync_frame_CPP     := dv/fsync/test_fsync.cpp
fsync_frame_ARGS    := +seed=2 +test=frame
fsync_frame_TIMEOUT := 300

# Reset in mid-stream and traffic from the first cycle after it
TESTS += fsync_reset
fsync_reset_TOP     := tb_fsync
fsync_reset_F       := dv/fsync/tb_fsync.f
fsync_reset_CPP     := dv/fsync/test_fsync.cpp
fsync_reset_ARGS    := +seed=3 +test=reset
fsync_reset_TIMEOUT := 300

# Frames on the kit's SRAM macro models
TESTS += fsync_frame_cells
fsync_frame_cells_TOP     := tb_fsync
fsync_frame_cells_F       := dv/fsync/tb_fsync_cells.f
fsync_frame_cells_CPP     := dv/fsync/test_fsync.cpp
fsync_frame_cells_ARGS    := +seed=4 +test=frame
fsync_frame_cells_TIMEOUT := 300

# B's share of the frame's last coded symbol in the frame event
TESTS += fsync_share
fsync_share_TOP     := tb_fsync
fsync_share_F       := dv/fsync/tb_fsync.f
fsync_share_CPP     := dv/fsync/test_fsync.cpp
fsync_share_ARGS    := +seed=5 +test=share
fsync_share_TIMEOUT := 300
