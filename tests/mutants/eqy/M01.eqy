# M01: vs_corr's reset tied off at the top level, the only change of the fault. The
# gate is vs_corr driven as M01 drives it (corr_rst_tied.sv); vs_corr reads rst_n
# only in its assertions, which synthesis does not see, so the outputs are the same.
[gold]
read_slang -D SYNTHESIS --top vs_corr rtl/vs_pkg.sv rtl/vs_corr.sv
prep -top vs_corr

[gate]
read_slang -D SYNTHESIS --top corr_rst_tied rtl/vs_pkg.sv rtl/vs_corr.sv tests/mutants/eqy/corr_rst_tied.sv
prep -top corr_rst_tied
flatten
hierarchy -top corr_rst_tied
rename corr_rst_tied vs_corr

[strategy sat]
use sat
depth 5
