# Queue-filling loop exits, a copy in its own region with other trip counts

#define TURNS 260
#define EXITS 54
#include "full_queue.S"
