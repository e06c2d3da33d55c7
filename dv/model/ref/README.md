# Reference functions for unit testbenches

These headers give the expected values that unit testbenches check the RTL against. They are
written from the specification alone, each as plain C++17 with the standard library only, and
favour clarity over speed. Everything is in namespace `mw_ref`. Choices the specification left
open are listed in DECISIONS.md.

A testbench includes the header it needs, for example
`#include "../../model/ref/mw_ref_parse.h"`, and `make test-ref` builds and runs the
self-tests in test/ (output in build/ref/).

| Header | Main functions |
|---|---|
| mw_ref_crc.h | `crc_bits`, `crc32_bytes`, `crc32c_bytes`, `key_bits`, `key_hash_input`, `key_words`, `flow_hash1`, `flow_hash2`, `flow_fingerprint`, `cache_set`, `bucket_a`, `bucket_b`, `flow_index`, `flow_hashes` |
| mw_ref_parse.h | `parse_frame` (parse status, flow flag, key, hashes, payload offset and length, TCP sequence and flags, frame status) |
| mw_ref_hcl.h | `rule_matches`, `match_vector`, `header_list`, `header_only`, `classify`, `interval_count`, `generate_header_rules`, `packet_for_rule` |
| mw_ref_search.h | `search_all`, `search_window`, `search_ending_in`, `fold_byte` |
| mw_ref_bloom.h | `h3_index`, `add_anchor`, `build_bloom`, `bloom_lookup`, `hit_vector`, `bloom_table_word`, `read_vh_localparams`, `read_h3_table` |
| mw_ref_rule.h | `make_rule_set`, `evaluate_packet`, `commit_packet`, `clear_set`, `verdict_max`, `modifier_holds`, `contents_present`, `select_shared` |

## H3 constants

The H3 constants are read at run time from the generated include file, so that the testbench
shares the table and not its generator. `read_h3_table(path, name)` evaluates every
localparam in the file (sized and unsized numbers, concatenation, replication and integer
arithmetic) and accepts three layouts, tried in this order:

| Layout | Q[c][k][j][b] is found at |
|---|---|
| One vector `name` | bits [16 × (((c × 3 + k) × 16 + j) × 8 + b) +: 16] |
| One vector per class and hash, `name_C<c>_K<k>` | bits [16 × (j × 8 + b) +: 16] |
| One constant per entry, `name_C<c>_K<k>_J<j>_B<b>` | the whole value |

Here c is the class (0, 1, 2 for 4-, 8- and 16-byte windows), k the hash, j the byte of the
window (0 is the first byte) and b the bit of that byte. Entries for bytes beyond a class's
window may be omitted. The default name is `ANC_H3_Q`.
