--timescale 1ns/100fs
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/bfm
+incdir+dv/models
-y dv/models
dv/model/ldsp_iss.sv
dv/bfm/ldsp_apb_bfm.sv
dv/bfm/ldsp_irq_bfm.sv
dv/gate/ldsp_gate_tb.sv
