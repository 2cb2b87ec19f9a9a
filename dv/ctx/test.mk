# Channel control unit tests

CTX_F   := dv/ctx/tb_ctx.f
CTX_CPP := dv/ctx/ctx_test.cpp dv/ctx/ctx_directed.cpp

# Random traffic on 32 channels at full rate, with commits, aborts, stalls and a reset
TESTS += ctx_random
ctx_random_TOP     := tb_ctx
ctx_random_F       := $(CTX_F)
ctx_random_CPP     := $(CTX_CPP)
ctx_random_ARGS    := +test=random +seed=1
ctx_random_TIMEOUT := 300

# Scheduler order, every transition and burst ending, the fixed counts and stale inputs
TESTS += ctx_fixed_counts
ctx_fixed_counts_TOP     := tb_ctx
ctx_fixed_counts_F       := $(CTX_F)
ctx_fixed_counts_CPP     := $(CTX_CPP)
ctx_fixed_counts_ARGS    := +name=ctx_fixed_counts +test=directed +cases=scheduler,lifecycle,endings,stale +seed=1
ctx_fixed_counts_TIMEOUT := 300

# Commits, aborts and results meeting on one channel cycle by cycle, reset with records held, and
# the active settings after reset
TESTS += ctx_collisions
ctx_collisions_TOP     := tb_ctx
ctx_collisions_F       := $(CTX_F)
ctx_collisions_CPP     := $(CTX_CPP)
ctx_collisions_ARGS    := +name=ctx_collisions +test=directed +cases=commits,aborts,abort,hit,reset,active +seed=1
ctx_collisions_TIMEOUT := 300

# A plain commit to a searching channel: adoption after 512 tokens, held and later hits
TESTS += ctx_commit_hit
ctx_commit_hit_TOP     := tb_ctx
ctx_commit_hit_F       := $(CTX_F)
ctx_commit_hit_CPP     := $(CTX_CPP)
ctx_commit_hit_ARGS    := +name=ctx_commit_hit +test=directed +cases=commit_hit,search +seed=1
ctx_commit_hit_TIMEOUT := 300

# Early burst ends: the DRAIN hold after a header above the limit and the quiet time
TESTS += ctx_early_end
ctx_early_end_TOP     := tb_ctx
ctx_early_end_F       := $(CTX_F)
ctx_early_end_CPP     := $(CTX_CPP)
ctx_early_end_ARGS    := +name=ctx_early_end +test=directed +cases=limit,quiet +seed=1
ctx_early_end_TIMEOUT := 300

# Shared-engine results after their application frame, with the late-result assertion allowed
TESTS += ctx_late
ctx_late_TOP     := tb_ctx
ctx_late_F       := $(CTX_F)
ctx_late_CPP     := $(CTX_CPP)
ctx_late_ARGS    := +test=late +seed=1 +ctx_late_ok
ctx_late_TIMEOUT := 120

# ANTENNA and COMBINE_SPAN through commit and abort into status and tokens, the hit's lane fields in
# the burst's tokens, and the record's ANTENNA and B share
TESTS += ctx_antenna
ctx_antenna_TOP     := tb_ctx
ctx_antenna_F       := $(CTX_F)
ctx_antenna_CPP     := $(CTX_CPP)
ctx_antenna_ARGS    := +name=ctx_antenna +test=directed +cases=antenna +seed=1
ctx_antenna_TIMEOUT := 120

# The aided quiet time by count and by adoption, the Aided bit and node memory updates
TESTS += ctx_aided
ctx_aided_TOP     := tb_ctx
ctx_aided_F       := $(CTX_F)
ctx_aided_CPP     := $(CTX_CPP)
ctx_aided_ARGS    := +name=ctx_aided +test=directed +cases=aided +seed=1
ctx_aided_TIMEOUT := 300

# Two aborts of the OFF channels 0 to 15 from 2 to 24 cycles apart: two ABORTED records on each, with
# epochs 0 and 1
TESTS += ctx_spacing_aborts
ctx_spacing_aborts_TOP     := tb_ctx
ctx_spacing_aborts_F       := $(CTX_F)
ctx_spacing_aborts_CPP     := $(CTX_CPP)
ctx_spacing_aborts_ARGS    := +name=ctx_spacing_aborts +test=directed +cases=spacing_aborts +seed=1
ctx_spacing_aborts_TIMEOUT := 120

# A plain commit, then an abort, of the OFF channels 16 to 31 from 2 to 24 cycles apart: one ABORTED
# record on each, with epoch 1
TESTS += ctx_spacing_commit_abort
ctx_spacing_commit_abort_TOP     := tb_ctx
ctx_spacing_commit_abort_F       := $(CTX_F)
ctx_spacing_commit_abort_CPP     := $(CTX_CPP)
ctx_spacing_commit_abort_ARGS    := +name=ctx_spacing_commit_abort +test=directed +cases=spacing_commit_abort +seed=1
ctx_spacing_commit_abort_TIMEOUT := 120

# Groups of COMMITs as close as the handshake allows over OFF, searching and bursting channels,
# with record stalls: every abort's ABORTED record and every certain epoch in the status
TESTS += ctx_spacing_random
ctx_spacing_random_TOP     := tb_ctx
ctx_spacing_random_F       := $(CTX_F)
ctx_spacing_random_CPP     := $(CTX_CPP)
ctx_spacing_random_ARGS    := +name=ctx_spacing_random +test=spacing +seed=1 +rounds=300
ctx_spacing_random_TIMEOUT := 300
