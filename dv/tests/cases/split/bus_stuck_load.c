#include "bus_stuck.h"

int main(void) { return bus_stuck(0, 0, 0, 0); }
