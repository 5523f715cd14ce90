rtl/csr/kin_csr_axil.sv
rtl/csr/kin_csr_errlog.sv
rtl/csr/kin_csr.sv
