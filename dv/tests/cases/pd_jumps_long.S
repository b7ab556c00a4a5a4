# Unpredicted direct jumps and calls, more of them after a long spin

#define HOP_LINES 160
#define HOP_DELAY 2000
#include "pd_jumps.S"
