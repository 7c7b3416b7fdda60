+incdir+../../../rtl/common
../../../rtl/common/alr_rst_sync.sv
../../../rtl/pkg/alr_pkg.sv
../../../rtl/md/alr_md_pkg.sv
../../../rtl/md/alr_md_fguard.sv
tb_md_fguard.sv
