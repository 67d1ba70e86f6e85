# Gate-level run of the synthesized block from X, taken by make gls and not by make test
gls_DIR     := dv/tests/gls
gls_TOP     := tb_lh_tsu
gls_FILES   := rtl/pkg/lh_pkg.sv dv/tb/tb_lh_tsu.sv
gls_MODULES := test_gls
gls_SEEDS   := 1
gls_TIMEOUT := 7200
