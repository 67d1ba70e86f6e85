SUITES += ptp_parse
ptp_parse_DIR     := dv/unit/ptp_parse
ptp_parse_TOP     := tb_lh_ptp_parse
ptp_parse_FILES   := rtl/pkg/lh_pkg.sv rtl/csr/lh_csr_pkg.sv rtl/ptp/parse.f rtl/csr/lh_csr_parse.sv \
                     dv/unit/ptp_parse/tb_lh_ptp_parse.sv
ptp_parse_MODULES := test_lh_ptp_parse
ptp_parse_DUT     := lh_ptp_parse lh_csr_parse
ptp_parse_SEEDS   := 1 2
