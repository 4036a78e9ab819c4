# M09: the merge stage's data registers load on place_valid || place_closes
# instead of place_valid && place_closes. merge_valid_q still needs both, so
# whenever the line is valid both copies loaded the same tuple, place, first
# place and address in the cycle before. A line that is not valid differs.
# Contract assumption: the line is a don't-care while line_valid is low. The
# partition unit pushes a line into its FIFO only with line_valid (or a
# table line, which replaces every field), so the harness shows the line
# only while line_valid is high. The proof starts both copies from reset.

[gold]
read_slang gold/rtl/hj/fx_hj_pkg.sv gold/rtl/fx_ram_sp.sv equiv/macros_blackbox.sv gold/rtl/hj/fx_hj_partition_lines.sv equiv/lines_view.sv --top lines_view
hierarchy -top lines_view
prep -top lines_view

[gate]
read_slang gate/rtl/hj/fx_hj_pkg.sv gate/rtl/fx_ram_sp.sv equiv/macros_blackbox.sv gate/rtl/hj/fx_hj_partition_lines.sv equiv/lines_view.sv --top lines_view
hierarchy -top lines_view
prep -top lines_view

# Reset, the merge stage and the raw line stay inside one partition
[match lines_view]
gold-nomatch first_q
gate-nomatch first_q
gold-nomatch core_rst_n
gate-nomatch core_rst_n
gold-nomatch line
gate-nomatch line
gold-nomatch line_valid
gate-nomatch line_valid
gold-nomatch u_lines.rst_n
gate-nomatch u_lines.rst_n
gold-nomatch u_lines.line
gate-nomatch u_lines.line
gold-nomatch u_lines.line_valid
gate-nomatch u_lines.line_valid
gold-nomatch u_lines.merge_*
gate-nomatch u_lines.merge_*

[collect lines_view]
group *

[strategy pdr]
use sby
engine abc pdr
