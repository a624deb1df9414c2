-f rtl/common/common.f
-f rtl/voter/voter.f
formal/qf_fv_vote_agree.sv
