# Reduced sizes of the units that are past the 40,000 cells a layout takes.
# LH_UNIT_SIZE=reduced builds such a unit with its defines here and names its
# work folder and design with a _reduced suffix. make pnr picks it for these
# units. The defines keep every part of the unit and shrink only its queues,
# tables and bank count.
LH_REDUCED_UNITS = lh_axi lh_mit lh_sched

# one subchannel, one rank, 2 bank groups (8 banks)
LH_REDUCED_DEFINES_lh_axi = -DLH_REDUCED
LH_REDUCED_DEFINES_lh_mit = -DLH_REDUCED

# 8 banks, 16 read and 8 write entries
LH_REDUCED_DEFINES_lh_sched = -DLH_REDUCED -DLH_RQ_DEPTH=16 -DLH_RQ_IDX_W=4 -DLH_WQ_DEPTH=8 -DLH_WQ_IDX_W=3
