+incdir+rtl
+define+RESET_X_TOP=frs_top
+define+RESET_X_ID=32'h46525343
dv/gls/tb_reset_x.sv
dv/gls/frs_top_shell.sv
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
