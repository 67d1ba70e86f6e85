rtl/match/lh_match_pkg.sv
rtl/match/lh_match_table.sv
rtl/match/lh_match_record.sv
rtl/match/lh_ab_match.sv
