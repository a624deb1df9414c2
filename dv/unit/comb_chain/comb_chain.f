-f rtl/common/common.f
-f rtl/common/sim.f
-f rtl/combiner/combiner.f
-f rtl/framer/framer.f
dv/unit/comb_chain/tb_comb_chain_top.sv
