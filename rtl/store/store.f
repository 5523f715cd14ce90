rtl/store/kin_store_pkg.sv
rtl/store/kin_bank_quarter.sv
rtl/store/kin_bank_alloc.sv
rtl/store/kin_bank_table.sv
rtl/store/kin_bank_read.sv
rtl/store/kin_bank_rowctl.sv
rtl/store/kin_bank_rlane.sv
rtl/store/kin_bank_write.sv
rtl/store/kin_bank_land.sv
rtl/store/kin_bank_commit.sv
rtl/store/kin_bank_walker.sv
rtl/store/kin_bank_credit.sv
rtl/store/kin_bank.sv
rtl/store/kin_xbar_stage.sv
rtl/store/kin_xbar_select.sv
rtl/store/kin_xbar_bank.sv
rtl/store/kin_xbar.sv
rtl/store/kin_store.sv
