[gold]
read_slang -I gold/rtl/include gold/rtl/sch/phc_sch_queue.v --top phc_sch_queue
prep -top phc_sch_queue

[gate]
read_slang -I rtl/include rtl/sch/phc_sch_queue.v --top phc_sch_queue
prep -top phc_sch_queue

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
