[tasks]
order
once
lost
cover

[options]
order: mode prove
order: depth 3
once: mode prove
once: depth 3
lost: mode prove
lost: depth 3
cover: mode cover
cover: depth 30

[engines]
order: smtbmc yices
once: smtbmc yices
lost: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D PHC_FRM_ORDER -I include phc_fe_slot_alloc.v phc_fifo.v phc_rrp_arb.v phc_rrp_order.v phc_rrp_out.v phc_rrp_formal.sv --top phc_rrp_formal
once: read_slang -D PHC_FRM_ONCE -I include phc_fe_slot_alloc.v phc_fifo.v phc_rrp_arb.v phc_rrp_order.v phc_rrp_out.v phc_rrp_formal.sv --top phc_rrp_formal
lost: read_slang -D PHC_FRM_LOST -I include phc_fe_slot_alloc.v phc_fifo.v phc_rrp_arb.v phc_rrp_order.v phc_rrp_out.v phc_rrp_formal.sv --top phc_rrp_formal
cover: read_slang -I include phc_fe_slot_alloc.v phc_fifo.v phc_rrp_arb.v phc_rrp_order.v phc_rrp_out.v phc_rrp_formal.sv --top phc_rrp_formal
prep -top phc_rrp_formal

[files]
include rtl/include
phc_fe_slot_alloc.v rtl/fe/phc_fe_slot_alloc.v
phc_fifo.v rtl/lib/phc_fifo.v
phc_rrp_arb.v rtl/rrp/phc_rrp_arb.v
phc_rrp_order.v rtl/rrp/phc_rrp_order.v
phc_rrp_out.v rtl/rrp/phc_rrp_out.v
phc_rrp_formal.sv formal/rrp/phc_rrp_formal.sv
