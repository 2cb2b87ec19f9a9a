# wr_fft unit tests

TESTS += fft_sqnr fft_detect fft_interp fft_sched

fft_sqnr_TOP     := tb_fft
fft_sqnr_F       := dv/fft/tb_fft.f
fft_sqnr_CPP     := dv/fft/fft_test.cpp
fft_sqnr_ARGS    := +seed=1 +test=sqnr
fft_sqnr_POST    := python3 dv/fft/check_fft.py sqnr $(RUN_DIR)
fft_sqnr_TIMEOUT := 300

fft_detect_TOP     := tb_fft
fft_detect_F       := dv/fft/tb_fft.f
fft_detect_CPP     := dv/fft/fft_test.cpp
fft_detect_ARGS    := +seed=1 +test=detect
fft_detect_POST    := python3 dv/fft/check_fft.py detect $(RUN_DIR)
fft_detect_TIMEOUT := 300

fft_interp_TOP     := tb_fft
fft_interp_F       := dv/fft/tb_fft.f
fft_interp_CPP     := dv/fft/fft_test.cpp
fft_interp_ARGS    := +seed=1 +test=interp
fft_interp_TIMEOUT := 300

fft_sched_TOP     := tb_fft
fft_sched_F       := dv/fft/tb_fft.f
fft_sched_CPP     := dv/fft/fft_test.cpp
fft_sched_ARGS    := +seed=1 +test=sched
fft_sched_TIMEOUT := 300

TESTS += fft_combined fft_combined_absent fft_combined_dead fft_sched_combined

fft_combined_TOP     := tb_fft
fft_combined_F       := dv/fft/tb_fft.f
fft_combined_CPP     := dv/fft/fft_test.cpp
fft_combined_ARGS    := +seed=1 +test=combined
fft_combined_POST    := python3 dv/fft/check_combined.py combined $(RUN_DIR)
fft_combined_TIMEOUT := 300

fft_combined_absent_TOP     := tb_fft
fft_combined_absent_F       := dv/fft/tb_fft.f
fft_combined_absent_CPP     := dv/fft/fft_test.cpp
fft_combined_absent_ARGS    := +seed=1 +test=absent
fft_combined_absent_POST    := python3 dv/fft/check_combined.py absent $(RUN_DIR)
fft_combined_absent_TIMEOUT := 300

fft_combined_dead_TOP     := tb_fft
fft_combined_dead_F       := dv/fft/tb_fft.f
fft_combined_dead_CPP     := dv/fft/fft_test.cpp
fft_combined_dead_ARGS    := +seed=1 +test=dead
fft_combined_dead_POST    := python3 dv/fft/check_combined.py dead $(RUN_DIR)
fft_combined_dead_TIMEOUT := 300

fft_sched_combined_TOP     := tb_fft
fft_sched_combined_F       := dv/fft/tb_fft.f
fft_sched_combined_CPP     := dv/fft/fft_test.cpp
fft_sched_combined_ARGS    := +seed=1 +test=sched_combined
fft_sched_combined_TIMEOUT := 300

TESTS += fft_kept_lanes

fft_kept_lanes_TOP     := tb_fft
fft_kept_lanes_F       := dv/fft/tb_fft.f
fft_kept_lanes_CPP     := dv/fft/fft_test.cpp
fft_kept_lanes_ARGS    := +seed=1 +test=kept_lanes
fft_kept_lanes_POST    := python3 dv/fft/check_combined.py kept_lanes $(RUN_DIR)
fft_kept_lanes_TIMEOUT := 300

# The schedule tests with the aided test on in every request
TESTS += fft_sched_aided fft_sched_combined_aided

fft_sched_aided_TOP     := tb_fft
fft_sched_aided_F       := dv/fft/tb_fft.f
fft_sched_aided_CPP     := dv/fft/fft_test.cpp
fft_sched_aided_ARGS    := +seed=1 +test=sched +aid=1
fft_sched_aided_TIMEOUT := 300

fft_sched_combined_aided_TOP     := tb_fft
fft_sched_combined_aided_F       := dv/fft/tb_fft.f
fft_sched_combined_aided_CPP     := dv/fft/fft_test.cpp
fft_sched_combined_aided_ARGS    := +seed=1 +test=sched_combined +aid=1
fft_sched_combined_aided_TIMEOUT := 300

# The aided test against its bit-exact model: single and combined jobs, kept hits
TESTS += fft_aided

fft_aided_TOP     := tb_fft
fft_aided_F       := dv/fft/tb_fft.f
fft_aided_CPP     := dv/fft/fft_test.cpp
fft_aided_ARGS    := +seed=1 +test=aided
fft_aided_POST    := python3 dv/fft/check_aided.py $(RUN_DIR)
fft_aided_TIMEOUT := 300
