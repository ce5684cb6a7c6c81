rtl/akb_ftq_store.v
rtl/akb_ftq_correct.v
rtl/akb_ftq_redirect.v
rtl/akb_ftq_retire.v
rtl/akb_ftq_fetch.v
rtl/akb_ftq.v
