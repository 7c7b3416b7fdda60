+incdir+../../../rtl/common
../../../rtl/common/alr_fifo.sv
../../../rtl/pkg/alr_pkg.sv
../../../rtl/md/alr_md_pkg.sv
../../../rtl/md/alr_md_charge.sv
../../../rtl/md/alr_md_pair.sv
tb_md_charge.sv
