# ACE-Lite port layout size

# Lay out the port with smaller slot tables, because at its full size of about
# 69,000 cells it is past the 40,000 cells up to which a unit is laid out
# whole. The read and
# write slots are cut to 6 and 4. Every other part of the port is kept, with
# the sixteen write buffer lines and their register-file macros. PORT 4 had the
# least slack of the four ACE-Lite ports when the units were last timed alone.
ifeq ($(ZCI_LAYOUT),1)
export VERILOG_TOP_PARAMS = PORT 4 RD_SLOTS 6 WR_SLOTS 4
endif
