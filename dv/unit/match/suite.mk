SUITES += match
match_DIR     := dv/unit/match
match_TOP     := tb_lh_ab_match
match_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/match/match.f dv/unit/match/tb_lh_ab_match.sv
match_MODULES := test_lh_ab_match
match_DUT     := lh_ab_match
match_SEEDS   := 1 2
