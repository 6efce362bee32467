#include "bus_stuck.h"

int main(void) { return bus_stuck(1, 0, 1, 0); }
