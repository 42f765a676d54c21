rtl/pkg/mrs_pkg.sv
rtl/if/mrs_cfg_if.sv
rtl/if/mrs_tbl_if.sv
rtl/if/mrs_stage_if.sv
rtl/if/mrs_rd_if.sv
rtl/if/mrs_evt_if.sv
rtl/if/mrs_hs_if.sv
rtl/common/mrs_fifo.sv
rtl/common/mrs_ram_1r1w.sv
rtl/common/mrs_ram_pad_read.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/mrs_cmul.sv
rtl/common/mrs_bfp_dec_mul.sv
rtl/common/mrs_bfp_dec_round.sv
rtl/common/mrs_bfp_dec.sv
rtl/snap/mrs_snap_land.sv
rtl/snap/mrs_snap_cal.sv
rtl/snap/mrs_snap_ddm_twiddle.sv
rtl/snap/mrs_snap_ddm_acc.sv
rtl/snap/mrs_snap_ddm_round.sv
rtl/snap/mrs_snap_ddm_lane.sv
rtl/snap/mrs_snap_ddm_row.sv
rtl/snap/mrs_snap_ddm_power.sv
rtl/snap/mrs_snap_ddm_pick.sv
rtl/snap/mrs_snap_ddm.sv
rtl/snap/mrs_snap_vel_rom.sv
rtl/snap/mrs_snap_vel_sine.sv
rtl/snap/mrs_snap_vel.sv
rtl/snap/mrs_snap_out.sv
rtl/snap/mrs_snap.sv
rtl/snap/mrs_snap_chk.sv
rtl/snap/mrs_snap_ddm_chk.sv
rtl/snap/mrs_snap_vel_chk.sv
rtl/snap/mrs_snap_bind.sv
dv/formal/snap/snap_formal.sv
dv/formal/snap/snap_sva.sv
dv/formal/snap/tb_snap_formal.sv
