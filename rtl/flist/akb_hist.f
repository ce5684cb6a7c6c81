rtl/akb_hist.v
rtl/akb_hist_entry.v
rtl/akb_hist_snap.v
rtl/akb_hist_update.v
rtl/akb_hist_loop.v
rtl/akb_hist_hash.v
rtl/akb_hist_rec.v
rtl/akb_hist_replay.v
rtl/akb_hist_sc.v
