#define DEV_BASE 0x40000000
#define DEV_IRQ_CTRL 0x4000F000

#define EXPECT(reg, value) \
  li t6, value;            \
  beq reg, t6, 9f;         \
  li gp, __LINE__;         \
  j fail;                  \
9:

#define PASS j pass
