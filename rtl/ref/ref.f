rtl/ref/phc_ref.v
