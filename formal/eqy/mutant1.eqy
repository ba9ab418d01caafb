[gold]
read_slang -I gold/rtl/include gold/rtl/sch/phc_sch_queue.v --top phc_sch_queue -G DEPTH=4 -G SLOT_W=2 -G CNT_W=3
prep -top phc_sch_queue

[gate]
read_slang -I rtl/include rtl/sch/phc_sch_queue.v --top phc_sch_queue -G DEPTH=4 -G SLOT_W=2 -G CNT_W=3
prep -top phc_sch_queue

[strategy sat]
use sat
depth 1
