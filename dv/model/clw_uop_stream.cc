#include "clw_uop_stream.h"

uint32_t ClwUopStream::add(const ClwCommit& commit, bool block_start, bool redirect) {
  (void)commit;
  (void)block_start;
  (void)redirect;
  ++total_;
  return 1;
}
