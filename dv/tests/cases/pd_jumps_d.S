# Unpredicted direct jumps and calls, a copy in its own region that starts its hops later

#define HOP_DELAY 420
#include "pd_jumps.S"
