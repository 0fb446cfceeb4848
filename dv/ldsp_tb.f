--timescale 1ns/100fs
--output-split-cfuncs 3000
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/bfm
+incdir+dv/models
-y dv/models
dv/model/ldsp_iss.sv
dv/bfm/ldsp_apb_bfm.sv
dv/bfm/ldsp_irq_bfm.sv
dv/bind/ldsp_apb_sva.sv
dv/bind/ldsp_axi_sva.sv
dv/bind/ldsp_commit_sva.sv
dv/bind/ldsp_dtcm_sva.sv
dv/bind/ldsp_fetch_sva.sv
dv/bind/ldsp_fifo_sva.sv
dv/bind/ldsp_inject_sva.sv
dv/bind/ldsp_issue_sva.sv
dv/bind/ldsp_lsu_sva.sv
dv/bind/ldsp_ptcm_sva.sv
dv/bind/ldsp_scalar_sva.sv
dv/bind/ldsp_scrub_sva.sv
dv/bind/ldsp_vmac_sva.sv
dv/bind/ldsp_valu_sva.sv
dv/bind/ldsp_repair_sva.sv
dv/bind/ldsp_commit_chk.sv
dv/bind/ldsp_dtcm_arb_prop.sv
dv/bind/ldsp_dtcm_ahead_prop.sv
dv/bind/ldsp_ptcm_arb_prop.sv
dv/bind/ldsp_commit_prop.sv
dv/bind/ldsp_replay_prop.sv
dv/tb/ldsp_tb.sv
