syn/ldsp_macros_bb.v
