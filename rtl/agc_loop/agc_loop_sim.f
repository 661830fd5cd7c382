// agc_loop simulation file list: the synthesis list; the block has no macro, so no
// behavioral model is added.
-f rtl/agc_loop/agc_loop.f
