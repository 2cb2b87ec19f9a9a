// Carrier and timing tracking
wr_trk_pkg.sv
wr_trk_cosine_rom.sv
wr_trk_recip_rom.sv
wr_trk_gain_rom.sv
wr_trk_power_rom.sv
wr_trk_arctan_rom.sv
wr_trk_rotator.sv
wr_trk_recip.sv
wr_trk_scale.sv
wr_trk_accum.sv
wr_trk_sample.sv
wr_trk_loop.sv
wr_trk_lock.sv
wr_trk_moments.sv
wr_trk_esn0.sv
wr_trk_gain.sv
wr_trk_normalise.sv
wr_trk_accum1.sv
wr_trk_lane1.sv
wr_trk_weigh.sv
wr_trk_combine_math.sv
wr_trk_combine_memories.sv
wr_trk_combine.sv
wr_trk_join.sv
wr_trk.sv
