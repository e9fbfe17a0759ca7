#include "random.h"

#define NODES 400
#define LOOKUPS 1000
#define KEY_RANGE 4096

struct node {
  unsigned int key;
  unsigned int count;
  struct node *left;
  struct node *right;
  struct node *next;
};

static struct node pool[NODES];
static int pool_used;
static struct node *list_tail;
static int walk_errors;
static unsigned int walk_last;

static struct node *insert(struct node *root, unsigned int key)
{
  struct node **link = &root;

  while (*link != 0) {
    struct node *node = *link;

    if (key == node->key) {
      node->count++;
      return root;
    }
    link = key < node->key ? &node->left : &node->right;
  }

  struct node *node = &pool[pool_used++];

  node->key = key;
  node->count = 1;
  node->left = 0;
  node->right = 0;
  node->next = 0;
  *link = node;
  return root;
}

static struct node *find(struct node *node, unsigned int key)
{
  while (node != 0 && node->key != key)
    node = key < node->key ? node->left : node->right;
  return node;
}

/* In-order walk that threads the nodes into a list in key order. */
static void thread(struct node *node)
{
  if (node == 0)
    return;
  thread(node->left);
  if (list_tail != 0) {
    if (node->key <= walk_last)
      walk_errors++;
    list_tail->next = node;
  }
  walk_last = node->key;
  list_tail = node;
  thread(node->right);
}

int main(void)
{
  unsigned long state = 0xbf58476d1ce4e5b9UL;
  unsigned int present[KEY_RANGE / 32];
  struct node *root = 0;
  int errors = 0;

  for (int i = 0; i < KEY_RANGE / 32; i++)
    present[i] = 0;

  /* BUILD */
  for (int i = 0; i < NODES; i++) {
    unsigned int key = random_below(&state, KEY_RANGE);

    root = insert(root, key);
    present[key / 32] |= 1U << (key % 32);
  }

  /* LOOKUPS AGAINST THE BITMAP */
  for (int i = 0; i < LOOKUPS; i++) {
    unsigned int key = random_below(&state, KEY_RANGE);
    int expected = (present[key / 32] >> (key % 32)) & 1;
    struct node *node = find(root, key);

    if ((node != 0) != expected)
      errors++;
  }

  list_tail = 0;
  walk_errors = 0;
  thread(root);
  errors += walk_errors;

  /* LIST WALK */
  unsigned int inserts = 0;
  unsigned int repeated = 0;
  int length = 0;
  struct node *head = root;

  while (head->left != 0)
    head = head->left;
  for (struct node *node = head; node != 0; node = node->next) {
    inserts += node->count;
    if (node->count > 1)
      repeated++;
    if ((node->key & 3) == 0 && find(root, node->key) != node)
      errors++;
    length++;
  }
  if (length != pool_used || inserts != NODES)
    errors++;

  unsigned int distinct = 0;

  for (int i = 0; i < KEY_RANGE / 32; i++)
    distinct += __builtin_popcount(present[i]);
  if (distinct != (unsigned int)length || repeated > distinct)
    errors++;

  return errors != 0;
}
