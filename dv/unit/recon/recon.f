+incdir+rtl
rtl/frs_ram_1r1w.v
rtl/frs_ram_macro.v
rtl/frs_mul36.v
rtl/frs_mont_mul.v
rtl/frs_garner_lane.v
rtl/frs_garner.v
rtl/frs_recon_lane.v
rtl/frs_recon.v
rtl/frs_packer.v
rtl/sva/frs_ram_1r1w_chk.sv
rtl/sva/frs_mont_mul_chk.sv
rtl/sva/frs_garner_chk.sv
rtl/sva/frs_recon_chk.sv
rtl/sva/frs_packer_chk.sv
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/fakeregfile_32x46.v
dv/unit/recon/tb_recon.sv
