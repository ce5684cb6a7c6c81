rtl/akb_train_lane.v
rtl/akb_train_build.v
rtl/akb_train_buffer.v
rtl/akb_train_rmw.v
rtl/akb_train_post.v
rtl/akb_train.v
rtl/akb_train_sc.v
