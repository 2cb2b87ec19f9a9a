# Shared wrapper tests

TESTS += wrappers
wrappers_TOP     := tb_wrappers
wrappers_F       := dv/common/test_wrappers/tb_wrappers.f
wrappers_CPP     := dv/common/test_wrappers/test_wrappers.cpp
wrappers_ARGS    := +seed=1
wrappers_TIMEOUT := 120

# The same traffic on the kit's SRAM macro models
TESTS += wrappers_cells
wrappers_cells_TOP     := tb_wrappers
wrappers_cells_F       := dv/common/test_wrappers/tb_wrappers_cells.f
wrappers_cells_CPP     := dv/common/test_wrappers/test_wrappers.cpp
wrappers_cells_ARGS    := +seed=2
wrappers_cells_TIMEOUT := 120
