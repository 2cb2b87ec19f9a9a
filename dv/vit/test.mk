# wr_vit unit tests

# Clean, noisy and corrupted frames against the reference decoder
TESTS += vit_decode
vit_decode_TOP     := tb_vit
vit_decode_F       := dv/vit/tb_vit.f
vit_decode_CPP     := dv/vit/test_vit.cpp dv/common/wr_air.cpp
vit_decode_ARGS    := +seed=1 +test=decode
vit_decode_TIMEOUT := 300

# Throughput, priority, stale jobs, buffer and event waits, reset
TESTS += vit_control
vit_control_TOP     := tb_vit
vit_control_F       := dv/vit/tb_vit.f
vit_control_CPP     := dv/vit/test_vit.cpp dv/common/wr_air.cpp
vit_control_ARGS    := +seed=2 +test=control
vit_control_TIMEOUT := 300

# Decode on the kit's SRAM macro models
TESTS += vit_decode_cells
vit_decode_cells_TOP     := tb_vit
vit_decode_cells_F       := dv/vit/tb_vit_cells.f
vit_decode_cells_CPP     := dv/vit/test_vit.cpp dv/common/wr_air.cpp
vit_decode_cells_ARGS    := +seed=3 +test=decode
vit_decode_cells_TIMEOUT := 300
