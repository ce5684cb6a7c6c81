rtl/akb_btb.v
rtl/akb_btb_far.v
rtl/akb_btb_decode.v
