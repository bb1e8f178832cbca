# M23 against the original CRC
#
# The extra loop pass writes one row past the end of a constant mask table, so
# the table, and the logic built from it, do not change. Slang reports that
# write as an error unless index-oob is waived.

[gold]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob rtl/access/blh_crc32c.sv --top blh_crc32c
prep -top blh_crc32c
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions -Wno-index-oob mutant/rtl/access/blh_crc32c.sv --top blh_crc32c
prep -top blh_crc32c
memory_map

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc
