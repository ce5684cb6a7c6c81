rtl/akb_train.v
