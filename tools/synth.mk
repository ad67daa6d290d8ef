# synthesis of a top by tools/synth.tcl
# $(1): top, $(2): output folder, $(3): further key=value words of the script
SYNTH_RUN = $(SYNTH_BIN) tools/synth.tcl top=$(1) out=$(2) $(3)
SYNTH_PARAM = param=$(1)
SYNTH_KEEP_UNITS := keep=units
# modules below the units that the layout keeps (PNR_KEEP) and the
# sign-off proves one by one
SYNTH_KEEP_PARTS = $(addprefix keep=,$(PNR_KEEP))
SYNTH_STAGES = stages=$(1)
# kept modules built in place, with the times of the whole design
SYNTH_KEEP_IN_PLACE := hierarchy=in_place

# slack by the layout estimate, from the log: $(1) log, $(2) output file
SYNTH_NOTE = tools/synth_note.sh $(1) > $(2)
