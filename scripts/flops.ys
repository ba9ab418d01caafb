hierarchy -top phc_top
proc
opt_clean
opt -nodffe -nosdff
memory -nomap
opt_clean
