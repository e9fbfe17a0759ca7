#include "random.h"

#define KEYS 600
#define CUTOFF 8

static unsigned int keys[KEYS];

static void insertion_sort(unsigned int *first, int count)
{
  for (int i = 1; i < count; i++) {
    unsigned int key = first[i];
    int j = i - 1;

    while (j >= 0 && first[j] > key) {
      first[j + 1] = first[j];
      j--;
    }
    first[j + 1] = key;
  }
}

static void quicksort(unsigned int *first, int count)
{
  while (count > CUTOFF) {
    unsigned int pivot = first[count / 2];
    int left = 0;
    int right = count - 1;

    /* HOARE PARTITION */
    while (left <= right) {
      while (first[left] < pivot)
        left++;
      while (first[right] > pivot)
        right--;
      if (left <= right) {
        unsigned int swap = first[left];

        first[left] = first[right];
        first[right] = swap;
        left++;
        right--;
      }
    }

    /* Recurse into the smaller side to bound the stack depth. */
    if (right + 1 < count - left) {
      quicksort(first, right + 1);
      first += left;
      count -= left;
    } else {
      quicksort(first + left, count - left);
      count = right + 1;
    }
  }
  insertion_sort(first, count);
}

int main(void)
{
  unsigned long state = 0x9e3779b97f4a7c15UL;
  unsigned long sum_before = 0;
  unsigned long xor_before = 0;
  unsigned long sum_after = 0;
  unsigned long xor_after = 0;
  int errors = 0;

  /* KEYS WITH REPEATS */
  for (int i = 0; i < KEYS; i++) {
    unsigned int key = random_next(&state) >> 40;

    if ((key & 7) == 0 && i > 0)
      key = keys[i - 1];
    keys[i] = key;
    sum_before += key;
    xor_before ^= key;
  }

  quicksort(keys, KEYS);

  /* ORDER AND CONTENTS */
  for (int i = 0; i < KEYS; i++) {
    if (i > 0 && keys[i - 1] > keys[i])
      errors++;
    sum_after += keys[i];
    xor_after ^= keys[i];
  }
  if (sum_after != sum_before || xor_after != xor_before)
    errors++;

  return errors != 0;
}
