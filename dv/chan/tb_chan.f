-F ../../rtl/common.f
-F ../../rtl/common_sim.f
-F ../../rtl/wr_chan/wr_chan.f
../../rtl/wr_chan/wr_chan_checker.sv
../../rtl/wr_chan/wr_chan_bind.sv
../../rtl/wr_chan/wr_chan_due_props.sv
../../rtl/wr_chan/wr_chan_due_props_bind.sv
tb_chan.sv
