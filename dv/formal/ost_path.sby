[tasks]
lookup
commit
select
spare
reads
waits
cover

[options]
mode prove
lookup: depth 8
select: depth 4
reads: depth 6
cover: mode cover
cover: depth 48

[engines]
lookup: smtbmc yices
select: smtbmc yices
cover: smtbmc yices
commit: abc pdr
spare: abc pdr
reads: smtbmc yices
waits: abc pdr

[script]
lookup: read_slang -D PROOF_LOOKUP -D ASSUME_SPARE --top ost_path_formal -f ost_path.f
commit: read_slang -D PROOF_COMMIT --top ost_path_formal -f ost_path.f
select: read_slang -D PROOF_SELECT --top ost_path_formal -f ost_path.f
spare: read_slang -D PROOF_SPARE --top ost_path_formal -f ost_path.f
reads: read_slang -D PROOF_READS --top ost_path_formal -f ost_path.f
waits: read_slang -D PROOF_WAITS --top ost_path_formal -f ost_path.f
cover: read_slang -D PROOF_COVER --top ost_path_formal -f ost_path.f
prep -top ost_path_formal

[files]
ost_path.f
rtl/ost_pkg.sv ../../rtl/ost_pkg.sv
rtl/ost_word_if.sv ../../rtl/ost_word_if.sv
rtl/ost_tap_if.sv ../../rtl/ost_tap_if.sv
rtl/ost_map_if.sv ../../rtl/ost_map_if.sv
rtl/ost_select_if.sv ../../rtl/ost_select_if.sv
rtl/ost_lane_read_if.sv ../../rtl/ost_lane_read_if.sv
rtl/ost_table_host_if.sv ../../rtl/ost_table_host_if.sv
rtl/ost_table_build_if.sv ../../rtl/ost_table_build_if.sv
rtl/ost_table_ctrl_if.sv ../../rtl/ost_table_ctrl_if.sv
rtl/ost_ingress_ctrl_if.sv ../../rtl/ost_ingress_ctrl_if.sv
dv/formal/ram/ost_ram_sp.sv ram/ost_ram_sp.sv
rtl/ost_ingress.sv ../../rtl/ost_ingress.sv
rtl/ost_correct.sv ../../rtl/ost_correct.sv
rtl/ost_table_bank.sv ../../rtl/ost_table_bank.sv
rtl/ost_tables_spare.sv ../../rtl/ost_tables_spare.sv
rtl/ost_tables.sv ../../rtl/ost_tables.sv
dv/formal/ost_path_formal.sv ost_path_formal.sv
