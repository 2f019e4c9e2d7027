# =============================================================================
# fhc_top_cts.sdc : constraints from clock tree synthesis on
# =============================================================================

# Read at the start of clock tree synthesis, over fhc_top.sdc

# =============================================================================
# Reset release
# =============================================================================

# Placement has buffered the reset net and the clock tree is built next, so
# the false path on rst_n is taken back here. The timing repair after clock
# tree synthesis and after global routing then sees the recovery and removal
# checks of the release.
unset_path_exceptions -from [get_ports rst_n]
