[tasks]
order
once
link
cover

[options]
order: mode prove
order: depth 2
once: mode prove
once: depth 2
link: mode prove
link: depth 2
cover: mode cover
cover: depth 12

[engines]
order: smtbmc yices
once: smtbmc yices
link: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D PHC_FRM_ORDER -I include phc_sch_queue.v phc_sch_formal.sv --top phc_sch_formal
once: read_slang -D PHC_FRM_ONCE -I include phc_sch_queue.v phc_sch_formal.sv --top phc_sch_formal
link: read_slang -D PHC_FRM_LINK -I include phc_sch_queue.v phc_sch_formal.sv --top phc_sch_formal
cover: read_slang -I include phc_sch_queue.v phc_sch_formal.sv --top phc_sch_formal
prep -top phc_sch_formal

[files]
include rtl/include
phc_sch_queue.v rtl/sch/phc_sch_queue.v
phc_sch_formal.sv formal/sch/phc_sch_formal.sv
