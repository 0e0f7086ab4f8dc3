[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top sal_window_formal sal_pkg.sv sal_tracker_pkg.sv sal_window_formal.sv
prep -top sal_window_formal

[files]
../rtl/common/sal_pkg.sv
../rtl/receiver/sal_tracker_pkg.sv
sal_window_formal.sv
