# modules kept in the layout netlist

# The transform engine keeps its butterfly lanes, multipliers, buffers and
# address logic as modules, which are proved one by one.
PNR_KEEP_frs_intt := frs_intt_bf frs_mont_mul frs_poly_buf frs_twiddle frs_intt_unload frs_intt_agen

# The Garner engine keeps its lanes and their multipliers for the same reason.
PNR_KEEP_frs_garner := frs_garner_lane frs_mont_mul
PNR_KEEP := $(sort $(PNR_KEEP_frs_intt) $(PNR_KEEP_frs_garner))

# whole top settings

# Register file macros with their pins facing each other leave channels too
# congested to route with the default halo, so they are pushed apart. The top
# keeps its units as modules in the routed netlist, so that each can be proved
# against its RTL apart from the wiring between them, and keeps the logic
# that only unread module outputs use.
PNR_SETTINGS_frs_top := MACRO_PLACE_HALO="6 6" OPENROAD_HIERARCHICAL=1 \
  PRE_FLOORPLAN_TCL=$(abspath syn/pnr/keep_dead_logic.tcl)
