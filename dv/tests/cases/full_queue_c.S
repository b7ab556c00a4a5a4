# Queue-filling loop exits, a copy in its own region with other trip counts

#define TURNS 320
#define EXITS 46
#include "full_queue.S"
