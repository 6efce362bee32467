#include "bus_stuck.h"

int main(void) { return bus_stuck(1, 1, 1, 1); }
