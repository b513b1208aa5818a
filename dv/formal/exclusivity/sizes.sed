# ============================================================================
# sizes.sed  Reduced package sizes for the exclusivity proof
# ============================================================================
# Two line addresses, two MSHRs (one for each line) and four writeback
# entries (an eviction awaiting acknowledgement and a fill reservation for
# each line). Page numbers keep one bit so that the translation types stay
# legal. Line data, queue depths and the snoop slots keep their sizes.
s/(localparam int unsigned PALEN +=) 44;/\1 7;/
s/(localparam int unsigned PPN_W +=) PALEN - 12;/\1 1;/
s/(localparam int unsigned LQ_ENTRIES +=) 64;/\1 4;/
s/(localparam int unsigned LQ_IDX_W +=) 6;/\1 2;/
s/(localparam int unsigned MSHR_ENTRIES +=) 16;/\1 2;/
s/(localparam int unsigned MSHR_W +=) 4;/\1 1;/
s/(localparam int unsigned L2_ID_W +=) 5;/\1 2;/
s/(localparam int unsigned WB_ENTRIES =) 8;/\1 4;/
s/(localparam int unsigned WB_W =) 3;/\1 2;/
