[tasks]
order
once
cover

[options]
order: mode prove
order: depth 3
once: mode prove
once: depth 3
cover: mode cover
cover: depth 30

[engines]
order: smtbmc yices
once: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D PHC_FRM_ORDER -I include phc_fifo.v phc_ram_1r1w.v phc_fe_slot_alloc.v phc_fe_burst.v phc_fe_map.v phc_fe_wr.v phc_fe_formal.sv --top phc_fe_formal
once: read_slang -D PHC_FRM_ONCE -I include phc_fifo.v phc_ram_1r1w.v phc_fe_slot_alloc.v phc_fe_burst.v phc_fe_map.v phc_fe_wr.v phc_fe_formal.sv --top phc_fe_formal
cover: read_slang -I include phc_fifo.v phc_ram_1r1w.v phc_fe_slot_alloc.v phc_fe_burst.v phc_fe_map.v phc_fe_wr.v phc_fe_formal.sv --top phc_fe_formal
prep -top phc_fe_formal

[files]
include rtl/include
phc_fifo.v rtl/lib/phc_fifo.v
phc_ram_1r1w.v rtl/lib/phc_ram_1r1w.v
phc_fe_slot_alloc.v rtl/fe/phc_fe_slot_alloc.v
phc_fe_burst.v rtl/fe/phc_fe_burst.v
phc_fe_map.v rtl/fe/phc_fe_map.v
phc_fe_wr.v rtl/fe/phc_fe_wr.v
phc_fe_formal.sv formal/fe/phc_fe_formal.sv
