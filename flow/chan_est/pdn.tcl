# Power grid for chan_est on IHP SG13G2: the platform's core grid, plus a
# macro grid that joins the Metal4 supply columns (VDD!, VDDARRAY!, VSS!) of the
# table and copy buffer macro by Metal5 stripes to TopMetal1.

# ---- global connections
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}
# The macro's periphery (VDD!) and array (VDDARRAY!) supplies are both the core
# supply here.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

# ---- voltage domain
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ---- standard-cell grid (as the platform's)
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} \
  -followpins -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
  -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

# ---- macro grid (the table and copy buffer macro)
# The supply columns are vertical Metal4 (unrotated or mirrored macros), so the
# horizontal Metal5 stripes cross every one of them; the pitch is volley_sync's,
# chosen for its ring macro and not yet checked on this macro by a layout run.
define_pdn_grid -macro -cells {RM_IHPSG13_1P_512x64_c2_bm_bist} \
  -name {ram_macro_grid} \
  -orient {R0 R180 MX MY} -voltage_domains {CORE} -halo {2.0 2.0}
add_pdn_stripe -grid {ram_macro_grid} -layer {Metal5} -width {2.0} -pitch {15.12} \
  -offset {3.0}
add_pdn_connect -grid {ram_macro_grid} -layers {Metal4 Metal5}
add_pdn_connect -grid {ram_macro_grid} -layers {Metal5 TopMetal1}
