# M48 against the original TAP controller, small build
#
# Outside capture and shift the next value of the data shift register is its
# own value, so loading it in every cycle changes nothing. The next value is
# left unmatched, so it is proved together with the register.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/access/blh_access_pkg.sv rtl/access/blh_tap_ctrl.sv --top blh_tap_ctrl
prep -top blh_tap_ctrl
flatten

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/build/small/blh_build_pkg.sv rtl/blh_pkg.sv rtl/access/blh_access_pkg.sv mutant/rtl/access/blh_tap_ctrl.sv --top blh_tap_ctrl
prep -top blh_tap_ctrl
flatten

[match *]
gold-nomatch *dr_shift_d

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc
