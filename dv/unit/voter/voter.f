-f rtl/common/common.f
-f rtl/voter/voter.f
dv/unit/voter/tb_voter_top.sv
