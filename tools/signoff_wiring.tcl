# =============================================================================
# signoff_wiring.tcl : router wiring check at sign-off
# =============================================================================

# Opens, dead ends and rings by metal, which the DRC report does not list
puts [format "signoff %-16s %s" wiring_faults [check_wiring]]
