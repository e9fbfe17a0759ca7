#include "random.h"

#define TABLE_KEYS 512
#define QUERIES 1500
#define HASH_SLOTS 1024
#define HASH_KEYS 600
#define EMPTY 0xffffffffU

static unsigned int table[TABLE_KEYS];
static unsigned int hash_keys[HASH_SLOTS];
static unsigned int hash_values[HASH_SLOTS];

static int binary_search(unsigned int key)
{
  int low = 0;
  int high = TABLE_KEYS - 1;

  while (low <= high) {
    int middle = (low + high) >> 1;

    if (table[middle] == key)
      return middle;
    if (table[middle] < key)
      low = middle + 1;
    else
      high = middle - 1;
  }
  return -1;
}

static unsigned int hash(unsigned int key)
{
  return (key * 0x9e3779b1U) >> 22;
}

static void hash_insert(unsigned int key, unsigned int value)
{
  unsigned int slot = hash(key);

  while (hash_keys[slot] != EMPTY && hash_keys[slot] != key)
    slot = (slot + 1) & (HASH_SLOTS - 1);
  hash_keys[slot] = key;
  hash_values[slot] = value;
}

static int hash_lookup(unsigned int key, unsigned int *value)
{
  unsigned int slot = hash(key);

  while (hash_keys[slot] != EMPTY) {
    if (hash_keys[slot] == key) {
      *value = hash_values[slot];
      return 1;
    }
    slot = (slot + 1) & (HASH_SLOTS - 1);
  }
  return 0;
}

int main(void)
{
  unsigned long state = 0x2545f4914f6cdd1dUL;
  int expected_hits = 0;
  int hits = 0;
  int errors = 0;

  /* SORTED TABLE OF EVEN KEYS */
  unsigned int key = 0;

  for (int i = 0; i < TABLE_KEYS; i++) {
    key += 2 + 2 * random_below(&state, 8);
    table[i] = key;
  }

  /* BINARY SEARCH, HITS AND MISSES */
  for (int i = 0; i < QUERIES; i++) {
    unsigned long pick = random_next(&state);
    int index = (pick >> 20) % TABLE_KEYS;
    unsigned int query = table[index];

    if (pick & 1) {
      expected_hits++;
    } else {
      /* odd keys are never in the table */
      query += (pick & 2) ? 1 : -1;
    }

    int found = binary_search(query);

    if (found >= 0) {
      hits++;
      if (table[found] != query)
        errors++;
    }
  }
  if (hits != expected_hits)
    errors++;

  /* HASH TABLE */
  for (int i = 0; i < HASH_SLOTS; i++)
    hash_keys[i] = EMPTY;
  for (int i = 0; i < HASH_KEYS; i++)
    hash_insert(table[i % TABLE_KEYS] * 3 + (i / TABLE_KEYS), i);

  expected_hits = 0;
  hits = 0;
  for (int i = 0; i < QUERIES; i++) {
    unsigned long pick = random_next(&state);
    int index = (pick >> 20) % HASH_KEYS;
    unsigned int query = table[index % TABLE_KEYS] * 3 + (index / TABLE_KEYS);
    unsigned int value;

    if (pick & 1)
      expected_hits++;
    else
      query += 2;

    if (hash_lookup(query, &value)) {
      hits++;
      if (value != (unsigned int)index)
        errors++;
    }
  }
  if (hits != expected_hits)
    errors++;

  return errors != 0;
}
