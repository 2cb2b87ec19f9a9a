// Carrier and timing tracking
wr_trk_cosine_rom.sv
wr_trk_recip_rom.sv
wr_trk_rotator.sv
wr_trk_recip.sv
wr_trk_scale.sv
wr_trk.sv
