# Queue-filling loop exits, a copy in its own region with other trip counts

#define TURNS 280
#define EXITS 50
#include "full_queue.S"
