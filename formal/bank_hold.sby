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
prove: exec -- python3 prover_rtl.py --out prover qf_pkg.sv qf_ram_2p.sv qf_framer_detect.sv qf_framer.sv
fault: exec -- python3 prover_rtl.py --out prover --fault qf_framer.sv "assign ram_write = write_q && stored_q && !hold_i[bank_q];" "assign ram_write = write_q && stored_q;" qf_pkg.sv qf_ram_2p.sv qf_framer_detect.sv qf_framer.sv
read_slang -D FORMAL prover/qf_pkg.sv prover/qf_ram_2p.sv prover/qf_framer_detect.sv prover/qf_framer.sv qf_fv_bank_hold.sv --top qf_fv_bank_hold
prep -top qf_fv_bank_hold

[files]
../rtl/pkg/qf_pkg.sv
../rtl/common/qf_ram_2p.sv
../rtl/framer/qf_framer_detect.sv
../rtl/framer/qf_framer.sv
prover_rtl.py
qf_fv_bank_hold.sv
