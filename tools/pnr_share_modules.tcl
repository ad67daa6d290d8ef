# before the first step, so that the setting is stored in 1_synth.odb
set_opt_config -share_modules 1
