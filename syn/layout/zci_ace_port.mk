# ACE port layout size

# Lay out the port with smaller slot tables, because at its full size of about
# 78,000 cells it is past the 40,000 cells up to which a unit is laid out
# whole. The read,
# DVM Complete and write slots are cut to 4, 1 and 4. Every other part of the
# port is kept, with the sixteen write buffer lines and their register-file
# macros. PORT 3 had the least slack of the four ACE ports when the units were
# last timed alone.
ifeq ($(ZCI_LAYOUT),1)
export VERILOG_TOP_PARAMS = PORT 3 RD_SLOTS 4 CPL_SLOTS 1 WR_SLOTS 4
endif
