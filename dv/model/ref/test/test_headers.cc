// Every reference header in one translation unit
#include "../mw_ref_bloom.h"
#include "../mw_ref_crc.h"
#include "../mw_ref_hcl.h"
#include "../mw_ref_parse.h"
#include "../mw_ref_rule.h"
#include "../mw_ref_search.h"
#include "ref_check.h"

int main() {
  REF_CHECK_EQ(mw_ref::kHashInputBits, 304);
  return ref_result("test-ref headers");
}
