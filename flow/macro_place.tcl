# Ring macro placement for volley_sync: top-left corner of the core, unrotated,
# so that its pins (all on its bottom edge) face the standard cells below and
# beside it, and the die stays the macro plus one L-shaped band of logic.
place_macro -macro_name u_ring_ram.u_macro -location {40.0 332.64} -orientation R0
