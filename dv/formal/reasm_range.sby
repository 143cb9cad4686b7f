[tasks]
records
buffered
piece
made
sources
ranges
rules

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G SPAN=255 -G TWO_BASES=1 --top fv_reasm_range mly_pkg.sv mly_reasm_pkg.sv mly_reasm_range.sv fv_reasm_range.sv
prep -top fv_reasm_range
records: chformal -assert -remove fv_reasm_range/c:a_* fv_reasm_range/c:a_records_* %d fv_reasm_range/c:a_cover_* %d
buffered: chformal -assert -remove fv_reasm_range/c:a_* fv_reasm_range/c:a_buffered_kept %d
piece: chformal -assert -remove fv_reasm_range/c:a_* fv_reasm_range/c:a_piece_kept %d
made: chformal -assert -remove fv_reasm_range/c:a_* fv_reasm_range/c:a_nothing_new %d fv_reasm_range/c:a_no_fin_made %d
sources: chformal -assert -remove fv_reasm_range/c:a_* fv_reasm_range/c:a_*_known %d fv_reasm_range/c:a_gap_hole %d fv_reasm_range/c:a_source* %d
ranges: chformal -assert -remove fv_reasm_range/c:a_* fv_reasm_range/c:a_ranges_legal %d
rules: chformal -assert -remove fv_reasm_range/c:a_* fv_reasm_range/c:a_*_advance %d fv_reasm_range/c:a_above_still %d fv_reasm_range/c:a_quiet %d

[files]
../../rtl/mly_pkg.sv
../../rtl/mly_reasm_pkg.sv
../../rtl/mly_reasm_range.sv
fv_reasm_range.sv
