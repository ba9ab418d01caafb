rtl/rrp/phc_rrp_arb.v
rtl/rrp/phc_rrp_capture.v
rtl/rrp/phc_rrp_order.v
rtl/rrp/phc_rrp_out.v
rtl/rrp/phc_rrp.v
