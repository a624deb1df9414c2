rtl/voter/qf_voter_group.sv
rtl/voter/qf_voter_centre.sv
rtl/voter/qf_voter_compare.sv
rtl/voter/qf_voter_stamps.sv
rtl/voter/qf_voter_record.sv
rtl/voter/qf_voter.sv
