#ifndef CLW_SW_RANDOM_H
#define CLW_SW_RANDOM_H

/* xorshift64, never seeded with zero */
static inline unsigned long random_next(unsigned long *state)
{
  unsigned long x = *state;

  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  *state = x;
  return x;
}

static inline unsigned long random_below(unsigned long *state, unsigned long limit)
{
  return (random_next(state) >> 11) % limit;
}

#endif
