[gold]
read_verilog -Igold/rtl/include gold/rtl/front/ldsp_fetch.v
read_verilog -lib -Igold/rtl/include gold/rtl/front/ldsp_align.v gold/rtl/front/ldsp_fetch_buf.v gold/rtl/front/ldsp_loop_ctl.v gold/rtl/front/ldsp_loop_pred.v gold/rtl/common/ldsp_secded_dec.v
prep -top ldsp_fetch

[gate]
read_verilog -Igate/rtl/include gate/rtl/front/ldsp_fetch.v
read_verilog -lib -Igate/rtl/include gate/rtl/front/ldsp_align.v gate/rtl/front/ldsp_fetch_buf.v gate/rtl/front/ldsp_loop_ctl.v gate/rtl/front/ldsp_loop_pred.v gate/rtl/common/ldsp_secded_dec.v
prep -top ldsp_fetch

# The mutant only changes reread_q in idle cycles, and drop reads it only when
# a line is in flight, so these three stay unmatched and are proved together.
[match ldsp_fetch]
gold-nomatch reread_q
gate-nomatch reread_q
gold-nomatch inflight_q
gate-nomatch inflight_q
gold-nomatch drop
gate-nomatch drop

[strategy formal]
use sby
depth 3
engine smtbmc
