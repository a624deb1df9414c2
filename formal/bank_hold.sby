[tasks]
prove
fault

[options]
prove: mode prove
prove: depth 4
fault: mode prove
fault: depth 4

[engines]
smtbmc yices

[script]
# The prover cannot read implications, so it reads copies without the RTL's own concurrent assertions
prove: exec -- python3 prover_rtl.py --out prover qf_pkg.sv qf_ram_2p.sv qf_framer_detect.sv qf_framer_copy.sv qf_framer_banks.sv qf_framer.sv
fault: exec -- python3 prover_rtl.py --out prover --fault qf_framer_banks.sv "assign ram_write = word_write && stored_q && !hold_i[write_bank];" "assign ram_write = word_write && stored_q;" qf_pkg.sv qf_ram_2p.sv qf_framer_detect.sv qf_framer_copy.sv qf_framer_banks.sv qf_framer.sv
read_slang -D FORMAL prover/qf_pkg.sv prover/qf_ram_2p.sv prover/qf_framer_detect.sv prover/qf_framer_copy.sv prover/qf_framer_banks.sv prover/qf_framer.sv qf_fv_bank_hold.sv --top qf_fv_bank_hold
prep -top qf_fv_bank_hold

[files]
../rtl/pkg/qf_pkg.sv
../rtl/common/qf_ram_2p.sv
../rtl/framer/qf_framer_detect.sv
../rtl/framer/qf_framer_copy.sv
../rtl/framer/qf_framer_banks.sv
../rtl/framer/qf_framer.sv
prover_rtl.py
qf_fv_bank_hold.sv
