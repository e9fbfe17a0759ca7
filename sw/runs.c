#include "random.h"

#define BYTES 6000
#define MAX_RUN 255
#define RUN_BINS 8

static unsigned char data[BYTES];
static unsigned char run_values[BYTES];
static unsigned char run_lengths[BYTES];
static unsigned char decoded[BYTES];
static int run_histogram[RUN_BINS];

/* Mostly repeats the last byte, and mostly draws new bytes from a small alphabet. */
static unsigned char next_byte(unsigned long *state, unsigned char last)
{
  unsigned long pick = random_next(state) >> 32;

  if ((pick & 3) != 0)
    return last;
  if ((pick & 0x1c) != 0)
    return 'a' + ((pick >> 5) & 3);
  return (pick >> 8) & 0xff;
}

int main(void)
{
  unsigned long state = 0x853c49e6748fea9bUL;
  int runs = 0;
  int changes = 0;
  int longest = 0;
  int errors = 0;

  for (int bin = 0; bin < RUN_BINS; bin++)
    run_histogram[bin] = 0;

  /* SKEWED INPUT */
  unsigned char last = 'a';

  for (int i = 0; i < BYTES; i++) {
    last = next_byte(&state, last);
    data[i] = last;
  }

  /* RUN-LENGTH ENCODE */
  int position = 0;

  while (position < BYTES) {
    unsigned char value = data[position];
    int length = 1;

    while (position + length < BYTES && data[position + length] == value && length < MAX_RUN)
      length++;
    run_values[runs] = value;
    run_lengths[runs] = length;
    runs++;

    if (length > longest)
      longest = length;
    if (length == 1)
      run_histogram[0]++;
    else if (length < 4)
      run_histogram[1]++;
    else if (length < 8)
      run_histogram[2]++;
    else
      run_histogram[3 + (length >= 16) + (length >= 32)]++;
    position += length;
  }

  /* DECODE AND COMPARE */
  position = 0;
  for (int run = 0; run < runs; run++) {
    for (int k = 0; k < run_lengths[run]; k++)
      decoded[position++] = run_values[run];
  }
  if (position != BYTES)
    errors++;
  for (int i = 0; i < BYTES; i++) {
    if (decoded[i] != data[i])
      errors++;
  }

  /* RUN COUNT FROM VALUE CHANGES */
  for (int i = 1; i < BYTES; i++) {
    if (data[i] != data[i - 1])
      changes++;
  }
  if (longest < MAX_RUN && runs != changes + 1)
    errors++;

  int binned = 0;

  for (int bin = 0; bin < RUN_BINS; bin++)
    binned += run_histogram[bin];
  if (binned != runs)
    errors++;

  return errors != 0;
}
