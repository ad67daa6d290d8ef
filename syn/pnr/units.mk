# settings of single units

# Register file macros with their pins facing each other leave channels too
# congested to route with the default halo, so they are pushed apart.
PNR_SETTINGS_frs_slots := MACRO_PLACE_HALO="6 6" CORE_UTILIZATION=40
PNR_SETTINGS_frs_intt = MACRO_PLACE_HALO="6 6" $(PNR_HIER_SETTINGS)
PNR_SETTINGS_frs_garner = MACRO_PLACE_HALO="6 6" $(PNR_HIER_SETTINGS)

# The transform engine keeps its butterfly lanes, multipliers, buffers and
# address logic as modules, which are proved one by one.
PNR_KEEP_frs_intt := frs_intt_bf frs_mont_mul frs_poly_buf frs_twiddle frs_intt_unload frs_intt_agen

# The Garner engine keeps its lanes and their multipliers for the same reason.
PNR_KEEP_frs_garner := frs_garner_lane frs_mont_mul
PNR_KEEP := $(sort $(PNR_KEEP_frs_intt) $(PNR_KEEP_frs_garner))

# The top keeps its units as modules in the routed netlist, so that each can
# be proved against its RTL apart from the wiring between them.
PNR_SETTINGS_frs_top := MACRO_PLACE_HALO="6 6" OPENROAD_HIERARCHICAL=1 \
  PRE_FLOORPLAN_TCL=$(abspath syn/pnr/keep_dead_logic.tcl)
