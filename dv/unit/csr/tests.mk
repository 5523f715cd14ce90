# =============================================================================
# tests.mk : control and status block tests
# =============================================================================

CSR_TB      := dv/unit/csr
CSR_SOURCES := dv/model/kin_model_pkg.sv dv/model/kin_model_arith.c \
               dv/common/kin_axil_host.sv $(CSR_TB)/tb_kin_csr.sv
# The block's file list leaves out the package, which must be read first. The
# width waivers are for the reference model package.
CSR_VFLAGS  := rtl/kin_pkg.sv +incdir+dv/model -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-WIDTHCONCAT

$(eval $(call kin_test,csr_registers,tb_kin_csr,rtl/csr/csr.f,$(CSR_SOURCES),+seed=81,81,$(CSR_VFLAGS)))
# Long random sequence, and one with the host holding bready and rready
$(eval $(call kin_test,csr_random,tb_kin_csr,rtl/csr/csr.f,$(CSR_SOURCES),+seed=82 +ops=12000,82,$(CSR_VFLAGS)))
$(eval $(call kin_test,csr_backpressure,tb_kin_csr,rtl/csr/csr.f,$(CSR_SOURCES),+seed=83 +response_wait=6,83,$(CSR_VFLAGS)))
