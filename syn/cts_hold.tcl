# Timing repair after CTS for a block whose macro inputs need long hold buffer chains
repair_timing_helper -max_buffer_percent 100

detailed_placement
check_placement -verbose
