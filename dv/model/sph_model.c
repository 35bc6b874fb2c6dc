/* Transaction-level reference model of line versions and agent states */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_AGENTS 64
#define STATE_I 0
#define STATE_S 1
#define STATE_E 2
#define STATE_O 3
#define STATE_M 4

struct home_txn;
struct eviction_log;
struct special_version;
struct io_write;
struct io_access;

/* Directory as the home must record it: owner (-1 for none) and sharers */
typedef struct {
  int owner;
  uint64_t sharers;
} dir_t;

typedef struct {
  uint64_t line;
  int used;
  int64_t version;
  int64_t mem_version;
  int64_t last_issued;
  uint8_t state[MAX_AGENTS];

  /* Home side */
  dir_t home;
  int mode;
  dir_t base;
  int base_mode;
  int64_t base_cycle;
  int64_t sf_sweep;
  struct home_txn *txn;
  struct eviction_log *evictions;
  struct io_access *io_queue;
  int recover_allowed;
  int recovers;
  uint64_t stray_expected;

  /* Coverage: last owner state of each agent, open requests, active slot */
  uint8_t held_state[MAX_AGENTS];
  int open_requests;
  int slot_active;

  /* Contents that differ from the store pattern, and I/O writes not yet seen to land */
  struct special_version *special;
  struct io_write *pending;
  uint64_t protect;
  int mem_pending;
  uint64_t mem_content[8];
} line_entry_t;

static line_entry_t *table;
static size_t table_size;
static size_t table_used;
static int agents = MAX_AGENTS;

static long errors;
static long stores;
static long checks;
static long state_changes;
static long mem_writes;

static const char state_name[] = "ISEOM";

static char state_char(int state) {
  return (state >= 0 && state <= STATE_M) ? state_name[state] : '?';
}

static size_t slot_of(uint64_t line, size_t size) {
  uint64_t hash = line * 0x9e3779b97f4a7c15ULL;
  return (size_t)(hash >> 17) & (size - 1);
}

static void table_grow(void) {
  size_t old_size = table_size;
  line_entry_t *old = table;
  table_size = old_size ? old_size * 2 : 1024;
  table = (line_entry_t *)calloc(table_size, sizeof(line_entry_t));
  if (!table) {
    fprintf(stderr, "sph_model: out of memory\n");
    exit(2);
  }
  for (size_t i = 0; i < old_size; i++) {
    if (old[i].used) {
      size_t slot = slot_of(old[i].line, table_size);
      while (table[slot].used) slot = (slot + 1) & (table_size - 1);
      table[slot] = old[i];
    }
  }
  free(old);
}

static line_entry_t *lookup(uint64_t line) {
  size_t slot;
  if (2 * (table_used + 1) > table_size) table_grow();
  slot = slot_of(line, table_size);
  while (table[slot].used && table[slot].line != line) slot = (slot + 1) & (table_size - 1);
  if (!table[slot].used) {
    memset(&table[slot], 0, sizeof(line_entry_t));
    table[slot].used = 1;
    table[slot].line = line;
    table[slot].home.owner = -1;
    table[slot].base.owner = -1;
    table[slot].mode = 1;
    table[slot].base_mode = 1;
    table[slot].base_cycle = -1;
    table[slot].sf_sweep = -1;
    table_used++;
  }
  return &table[slot];
}

static void violation(int agent, uint64_t line, const char *rule, const char *expected,
                      const char *seen) {
  errors++;
  printf("sph_model: ERROR agent %d line 0x%llx: %s, expected %s, seen %s\n", agent,
         (unsigned long long)line, rule, expected, seen);
  fflush(stdout);
}

static void holders_text(const line_entry_t *entry, char *text, size_t size) {
  size_t used = 0;
  text[0] = '\0';
  for (int a = 0; a < agents && used + 8 < size; a++) {
    if (entry->state[a] != STATE_I) {
      used += (size_t)snprintf(text + used, size - used, "%s%d:%c", used ? " " : "", a,
                               state_char(entry->state[a]));
    }
  }
  if (!used) snprintf(text, size, "none");
}

/* Single writer or many readers, and at most one O */
static void check_owners(int agent, const line_entry_t *entry) {
  int holders = 0;
  int exclusive = 0;
  int owned = 0;
  char seen[MAX_AGENTS * 8];
  for (int a = 0; a < agents; a++) {
    int state = entry->state[a];
    if (state != STATE_I) holders++;
    if (state == STATE_M || state == STATE_E) exclusive++;
    if (state == STATE_O) owned++;
  }
  if (exclusive > 1 || (exclusive == 1 && holders > 1)) {
    holders_text(entry, seen, sizeof(seen));
    violation(agent, entry->line, "single writer", "one M or E holder and no other copy", seen);
  }
  if (owned > 1) {
    holders_text(entry, seen, sizeof(seen));
    violation(agent, entry->line, "single owner", "at most one O holder", seen);
  }
}

/* Memory keeps its content over a reset while caches lose theirs, so every
   line falls back to the version last written to memory. Versions are never
   handed out twice, to keep data from before the reset recognizable, and the
   counts run on so that a reset cannot hide an earlier violation. */
static void home_reset(void);
static void pending_clear(line_entry_t *entry);
static int64_t content_install(line_entry_t *entry, const uint64_t word[]);

void sph_model_init(int num_agents) {
  agents = (num_agents > 0 && num_agents <= MAX_AGENTS) ? num_agents : MAX_AGENTS;
  if (!table) table_grow();
  for (size_t i = 0; i < table_size; i++) {
    if (table[i].used) {
      memset(table[i].state, 0, sizeof(table[i].state));
      table[i].version = table[i].mem_version;
      pending_clear(&table[i]);
      if (table[i].mem_pending) content_install(&table[i], table[i].mem_content);
    }
  }
  home_reset();
}

/* Pattern words 2..7: a splitmix64 finalizer over line, version and word index */
long long sph_model_word(long long line, long long version, int word) {
  uint64_t x = (uint64_t)line * 0x9e3779b97f4a7c15ULL;
  x ^= (uint64_t)version * 0xc2b2ae3d27d4eb4fULL;
  x += (uint64_t)word * 0x165667b19e3779f9ULL;
  x ^= x >> 30;
  x *= 0xbf58476d1ce4e5b9ULL;
  x ^= x >> 27;
  x *= 0x94d049bb133111ebULL;
  x ^= x >> 31;
  return (long long)x;
}

/* Line contents. A version holds the store pattern (word 0 the version, word
   1 the line, the rest hashed) unless an atomic, an I/O write or a store to a
   line with kept bytes made it something else; those are listed per line. */
#define LINE_WORDS 8
#define LINE_BYTES 64
#define MAX_CHAIN 3

typedef struct special_version {
  int64_t version;
  int64_t io_accepted;
  uint64_t word[LINE_WORDS];
  struct special_version *next;
} special_version_t;

/* A pending change to a line: an I/O write, or an atomic between its request
   and its atomic-old line */
typedef struct io_write {
  int handle;
  int64_t accepted;
  uint64_t strobe;
  uint64_t word[LINE_WORDS];
  int atomic;
  int op;
  int wide;
  int unit;
  uint64_t operand;
  uint64_t compare;
  struct io_write *next;
} io_write_t;

static long atomics;
static long io_writes;
static long io_reads;
static int io_handles;

static void words_of(const uint32_t *data, uint64_t word[]) {
  for (int w = 0; w < LINE_WORDS; w++) word[w] = (uint64_t)data[2 * w] | ((uint64_t)data[2 * w + 1] << 32);
}

static unsigned byte_of(const uint64_t word[], int b) { return (unsigned)(word[b / 8] >> (8 * (b % 8))) & 0xffu; }

static void byte_set(uint64_t word[], int b, unsigned value) {
  word[b / 8] &= ~(0xffULL << (8 * (b % 8)));
  word[b / 8] |= (uint64_t)(value & 0xffu) << (8 * (b % 8));
}

static int masked_equal(const uint64_t a[], const uint64_t b[], uint64_t mask) {
  for (int i = 0; i < LINE_BYTES; i++) {
    if (((mask >> i) & 1) && byte_of(a, i) != byte_of(b, i)) return 0;
  }
  return 1;
}

static void pattern_content(uint64_t line, int64_t version, uint64_t word[]) {
  word[0] = (uint64_t)version;
  word[1] = line;
  for (int w = 2; w < LINE_WORDS; w++) word[w] = (uint64_t)sph_model_word((long long)line, version, w);
}

static const special_version_t *special_find(const line_entry_t *entry, int64_t version) {
  for (const special_version_t *s = entry->special; s; s = s->next) {
    if (s->version == version) return s;
  }
  return NULL;
}

static void content_of(const line_entry_t *entry, int64_t version, uint64_t word[]) {
  const special_version_t *s = special_find(entry, version);
  if (s) memcpy(word, s->word, sizeof(s->word));
  else pattern_content(entry->line, version, word);
}

/* A changed content becomes the next version. Unchanged content keeps the
   current version, so that one content never names two versions in a row. */
static int64_t content_install(line_entry_t *entry, const uint64_t word[]) {
  uint64_t current[LINE_WORDS];
  special_version_t *s;
  content_of(entry, entry->version, current);
  if (!memcmp(current, word, sizeof(current))) return entry->version;
  if (entry->last_issued < entry->version) entry->last_issued = entry->version;
  entry->last_issued++;
  entry->version = entry->last_issued;
  s = (special_version_t *)calloc(1, sizeof(special_version_t));
  if (!s) exit(2);
  s->version = entry->version;
  s->io_accepted = -1;
  memcpy(s->word, word, sizeof(s->word));
  s->next = entry->special;
  entry->special = s;

  /* Memory may already hold this content, written before the model knew it */
  if (entry->mem_pending && !memcmp(entry->mem_content, word, sizeof(current))) {
    entry->mem_pending = 0;
    entry->mem_version = entry->version;
  }
  return entry->version;
}

static long long protected_store(line_entry_t *entry) {
  uint64_t old[LINE_WORDS];
  uint64_t word[LINE_WORDS];
  content_of(entry, entry->version, old);
  if (entry->last_issued < entry->version) entry->last_issued = entry->version;
  pattern_content(entry->line, entry->last_issued + 1, word);
  for (int b = 0; b < LINE_BYTES; b++) {
    if ((entry->protect >> b) & 1) byte_set(word, b, byte_of(old, b));
  }
  return content_install(entry, word);
}

static void alu_apply(uint64_t word[], int op, int wide, int unit, uint64_t operand, uint64_t compare) {
  uint64_t old = 0;
  uint64_t result;
  uint64_t mask = wide ? ~0ULL : 0xffffffffULL;
  int size = wide ? 8 : 4;
  int offset = (unit & 15) * 4;
  if (offset + size > LINE_BYTES) return;
  for (int b = size - 1; b >= 0; b--) old = (old << 8) | byte_of(word, offset + b);
  switch (op) {
    case 0: result = (old + operand) & mask; break;
    case 1: result = operand & mask; break;
    case 2: result = (old == (compare & mask)) ? (operand & mask) : old; break;
    default: result = old; break;
  }
  for (int b = 0; b < size; b++) byte_set(word, offset + b, (unsigned)(result >> (8 * b)));
}

static void merge_write(uint64_t word[], const io_write_t *write) {
  if (write->atomic) {
    alu_apply(word, write->op, write->wide, write->unit, write->operand, write->compare);
    return;
  }
  for (int b = 0; b < LINE_BYTES; b++) {
    if ((write->strobe >> b) & 1) byte_set(word, b, byte_of(write->word, b));
  }
}

static io_write_t *pending_find(line_entry_t *entry, int handle) {
  for (io_write_t *write = entry->pending; write; write = write->next) {
    if (write->handle == handle) return write;
  }
  return NULL;
}

static void pending_unlink(line_entry_t *entry, io_write_t *write) {
  io_write_t **link = &entry->pending;
  while (*link && *link != write) link = &(*link)->next;
  if (*link) *link = write->next;
  free(write);
}

static void pending_clear(line_entry_t *entry) {
  while (entry->pending) pending_unlink(entry, entry->pending);
}

/* I/O writes land unseen, so data that shows the current content merged with
   up to MAX_CHAIN pending writes is evidence that they have landed */
static int chain_search(line_entry_t *entry, const uint64_t base[], const uint64_t seen[], uint64_t mask,
                        io_write_t *chain[], int depth, int with_atomics, int64_t accepted_by) {
  for (io_write_t *write = entry->pending; write; write = write->next) {
    uint64_t merged[LINE_WORDS];
    int used = (write->atomic && !with_atomics) || (accepted_by >= 0 && write->accepted > accepted_by);
    for (int d = 0; d < depth; d++) used |= chain[d] == write;
    if (used) continue;
    memcpy(merged, base, sizeof(merged));
    merge_write(merged, write);
    /* A write that changes nothing (a compare-swap that misses) cannot be
       shown to have landed, so it stays pending until its own completion */
    if (!memcmp(merged, base, sizeof(merged))) continue;
    chain[depth] = write;
    if (masked_equal(merged, seen, mask)) return depth + 1;
    if (depth + 1 < MAX_CHAIN) {
      int found = chain_search(entry, merged, seen, mask, chain, depth + 1, with_atomics, accepted_by);
      if (found) return found;
    }
  }
  return 0;
}

/* An I/O write that lands tags the version it makes with its acceptance cycle */
static void io_write_land_one(line_entry_t *entry, io_write_t *write) {
  uint64_t content[LINE_WORDS];
  int64_t before = entry->version;
  content_of(entry, entry->version, content);
  merge_write(content, write);
  content_install(entry, content);
  if (entry->version != before && !write->atomic) {
    special_version_t *s = (special_version_t *)special_find(entry, entry->version);
    if (s) s->io_accepted = write->accepted;
  }
  pending_unlink(entry, write);
}

/* The bridge serves a line's writes in the order it accepted them, so every
   pending I/O write accepted earlier has landed before this one */
static void io_write_land(line_entry_t *entry, io_write_t *write) {
  while (!write->atomic && write->accepted >= 0) {
    io_write_t *earliest = NULL;
    for (io_write_t *other = entry->pending; other; other = other->next) {
      if (other == write || other->atomic || other->accepted < 0 || other->accepted >= write->accepted) continue;
      if (!earliest || other->accepted < earliest->accepted) earliest = other;
    }
    if (!earliest) break;
    io_write_land_one(entry, earliest);
  }
  io_write_land_one(entry, write);
}

static int pending_landed(line_entry_t *entry, const uint64_t seen[], uint64_t mask, int64_t accepted_by) {
  io_write_t *chain[MAX_CHAIN];
  int handles[MAX_CHAIN];
  uint64_t current[LINE_WORDS];
  int length;
  if (!entry->pending) return 0;
  content_of(entry, entry->version, current);
  length = chain_search(entry, current, seen, mask, chain, 0, 0, accepted_by);
  for (int d = 0; d < length; d++) handles[d] = chain[d]->handle;

  /* Landing one write can land earlier ones of the chain with it */
  for (int d = 0; d < length; d++) {
    io_write_t *write = pending_find(entry, handles[d]);
    if (write) io_write_land(entry, write);
  }
  return length > 0;
}

/* Version whose content is seen: the current one first, then the current one
   after landed I/O writes, then any older one; -1 for an unknown content */
static int64_t identify_current(line_entry_t *entry, const uint64_t seen[]) {
  uint64_t content[LINE_WORDS];
  content_of(entry, entry->version, content);
  if (!memcmp(content, seen, sizeof(content))) return entry->version;
  if (pending_landed(entry, seen, ~0ULL, -1)) return entry->version;
  return -1;
}

static int64_t identify_older(line_entry_t *entry, const uint64_t seen[]) {
  uint64_t content[LINE_WORDS];
  if (seen[1] == entry->line && !special_find(entry, (int64_t)seen[0])) {
    pattern_content(entry->line, (int64_t)seen[0], content);
    if (!memcmp(content, seen, sizeof(content))) return (int64_t)seen[0];
  }
  for (const special_version_t *s = entry->special; s; s = s->next) {
    if (!memcmp(s->word, seen, sizeof(s->word))) return s->version;
  }
  return -1;
}

static int64_t identify(line_entry_t *entry, const uint64_t seen[]) {
  int64_t version = identify_current(entry, seen);
  return version >= 0 ? version : identify_older(entry, seen);
}

long long sph_model_current(long long line) { return lookup((uint64_t)line)->version; }

long long sph_model_mem_version(long long line) { return lookup((uint64_t)line)->mem_version; }

long long sph_model_line_word(long long line, long long version, int word) {
  uint64_t content[LINE_WORDS];
  content_of(lookup((uint64_t)line), version, content);
  return (long long)content[word & (LINE_WORDS - 1)];
}

long long sph_model_identify(long long line, const uint32_t *data) {
  uint64_t seen[LINE_WORDS];
  words_of(data, seen);
  return identify(lookup((uint64_t)line), seen);
}

/* Bytes of the line that stores leave alone, such as atomic counters */
void sph_model_protect(long long line, long long mask) { lookup((uint64_t)line)->protect = (uint64_t)mask; }

/* An atomic request left its agent. Its result may reach memory before the
   atomic-old line reaches the agent, and only the atomic-old line applies it. */
int sph_model_atomic_begin(long long line, int op, int wide, int unit, long long operand, long long compare) {
  line_entry_t *entry = lookup((uint64_t)line);
  io_write_t *write = (io_write_t *)calloc(1, sizeof(io_write_t));
  io_write_t **tail = &entry->pending;
  if (!write) exit(2);
  write->handle = ++io_handles;
  write->accepted = -1;
  write->atomic = 1;
  write->op = op;
  write->wide = wide;
  write->unit = unit;
  write->operand = (uint64_t)operand;
  write->compare = (uint64_t)compare;
  while (*tail) tail = &(*tail)->next;
  *tail = write;
  return write->handle;
}

/* The old line of an atomic arrived at its requester: every copy must be gone
   and the data current. The operation then makes the next version. */
int sph_model_atomic(int agent, long long line, int handle, const uint32_t *data) {
  line_entry_t *entry = lookup((uint64_t)line);
  io_write_t *atomic = pending_find(entry, handle);
  uint64_t seen[LINE_WORDS];
  uint64_t word[LINE_WORDS];
  int64_t version;
  long before = errors;
  char expected[48];
  char seen_text[MAX_AGENTS * 8];

  atomics++;
  words_of(data, seen);
  version = identify(entry, seen);
  if (version != entry->version) {
    snprintf(expected, sizeof(expected), "version %lld", (long long)entry->version);
    if (version < 0) snprintf(seen_text, sizeof(seen_text), "unknown data");
    else snprintf(seen_text, sizeof(seen_text), "version %lld", (long long)version);
    violation(agent, (uint64_t)line, "atomic-old data", expected, seen_text);
  }
  holders_text(entry, seen_text, sizeof(seen_text));
  if (strcmp(seen_text, "none")) violation(agent, (uint64_t)line, "atomic with a copy left", "none", seen_text);
  if (!atomic) {
    violation(agent, (uint64_t)line, "atomic-old", "a pending atomic", "none");
    return (int)(errors - before);
  }
  content_of(entry, entry->version, word);
  merge_write(word, atomic);
  content_install(entry, word);
  pending_unlink(entry, atomic);
  return (int)(errors - before);
}

/* An I/O write whose beats are all in. It lands unseen, and counts as landed
   at the latest when its response arrives. */
int sph_model_io_write_begin(long long line, long long strobe, const uint32_t *data) {
  line_entry_t *entry = lookup((uint64_t)line);
  io_write_t *write = (io_write_t *)calloc(1, sizeof(io_write_t));
  io_write_t **tail = &entry->pending;
  if (!write) exit(2);
  io_writes++;
  write->handle = ++io_handles;
  write->accepted = -1;
  write->strobe = (uint64_t)strobe;
  words_of(data, write->word);
  while (*tail) tail = &(*tail)->next;
  *tail = write;
  return write->handle;
}

void sph_model_io_write_done(long long line, int handle) {
  line_entry_t *entry = lookup((uint64_t)line);
  io_write_t *write = pending_find(entry, handle);
  if (write) io_write_land(entry, write);
}

long long sph_model_io_read_begin(long long line) {
  io_reads++;
  return lookup((uint64_t)line)->version;
}

static int64_t io_accepted_at(const line_entry_t *entry, int id);

/* The read bytes must be one content the line held since the read was
   accepted. The bridge serves a line's accesses in the order it accepted
   them, so the read cannot show an I/O write accepted after it, nor any
   version that came after such a write. */
int sph_model_io_read_check(long long line, long long first, int id, long long mask, const uint32_t *data) {
  line_entry_t *entry = lookup((uint64_t)line);
  uint64_t seen[LINE_WORDS];
  uint64_t content[LINE_WORDS];
  char expected[64];
  int64_t accepted = io_accepted_at(entry, id);
  int64_t last = entry->version;
  words_of(data, seen);
  if (accepted >= 0) {
    for (const special_version_t *s = entry->special; s; s = s->next) {
      if (s->io_accepted > accepted && s->version >= first && s->version <= last) last = s->version - 1;
    }
  }
  for (int64_t version = last; version >= first && version >= 0; version--) {
    content_of(entry, version, content);
    if (masked_equal(content, seen, (uint64_t)mask)) return 0;
  }
  if (last == entry->version && pending_landed(entry, seen, (uint64_t)mask, accepted)) return 0;
  snprintf(expected, sizeof(expected), "a version from %lld to %lld", first, (long long)last);
  violation(-1, (uint64_t)line, "I/O read data", expected, "other bytes");
  return 1;
}

void sph_model_mem_write(long long line, long long version);

/* A memory write of a whole line, named by its content */
void sph_model_mem_line(long long line, const uint32_t *data) {
  line_entry_t *entry = lookup((uint64_t)line);
  uint64_t seen[LINE_WORDS];
  int64_t version;
  char expected[48];
  words_of(data, seen);
  version = identify_current(entry, seen);
  if (version < 0) {
    io_write_t *chain[MAX_CHAIN];
    uint64_t current[LINE_WORDS];

    /* The result of an atomic whose atomic-old line is still on its way.
       Memory takes the version once the atomic-old line applies it. */
    content_of(entry, entry->version, current);
    if (chain_search(entry, current, seen, ~0ULL, chain, 0, 1, -1)) {
      entry->mem_pending = 1;
      memcpy(entry->mem_content, seen, sizeof(seen));
      mem_writes++;
      return;
    }
    version = identify_older(entry, seen);
  }
  if (version < 0) {
    snprintf(expected, sizeof(expected), "version %lld or a landed I/O write", (long long)entry->version);
    violation(-1, (uint64_t)line, "memory write of data the model does not know", expected, "unknown data");
    return;
  }
  entry->mem_pending = 0;
  sph_model_mem_write(line, version);
}

void sph_model_set_state(int agent, long long line, int state) {
  line_entry_t *entry;
  char expected[48];
  char seen[48];
  if (agent < 0 || agent >= agents || state < STATE_I || state > STATE_M) {
    snprintf(expected, sizeof(expected), "agent < %d, state I..M", agents);
    snprintf(seen, sizeof(seen), "agent %d state %d", agent, state);
    violation(agent, (uint64_t)line, "bad state report", expected, seen);
    return;
  }
  entry = lookup((uint64_t)line);
  entry->state[agent] = (uint8_t)state;
  if (state >= STATE_E) entry->held_state[agent] = (uint8_t)state;
  state_changes++;
  check_owners(agent, entry);
}

long long sph_model_store(int agent, long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  char seen[4];
  if (agent < 0 || agent >= agents || entry->state[agent] != STATE_M) {
    snprintf(seen, sizeof(seen), "%c",
             (agent >= 0 && agent < agents) ? state_char(entry->state[agent]) : '?');
    violation(agent, (uint64_t)line, "store", "M", seen);
  }
  stores++;
  if (entry->protect) return protected_store(entry);
  if (entry->last_issued < entry->version) entry->last_issued = entry->version;
  entry->last_issued++;
  entry->version = entry->last_issued;
  return entry->version;
}

void sph_model_check_data(int agent, long long line, long long version) {
  line_entry_t *entry = lookup((uint64_t)line);
  char expected[48];
  char seen[48];
  checks++;
  if (version != entry->version) {
    snprintf(expected, sizeof(expected), "version %lld", (long long)entry->version);
    snprintf(seen, sizeof(seen), "version %lld", version);
    violation(agent, (uint64_t)line, "data", expected, seen);
  }
}

/* Writes of one line must reach memory in serialization order */
void sph_model_mem_write(long long line, long long version) {
  line_entry_t *entry = lookup((uint64_t)line);
  char expected[48];
  char seen[48];
  if (version < entry->mem_version) {
    snprintf(expected, sizeof(expected), "version %lld or later", (long long)entry->mem_version);
    snprintf(seen, sizeof(seen), "version %lld", version);
    violation(-1, (uint64_t)line, "memory write order", expected, seen);
  }
  entry->mem_version = version;
  mem_writes++;

  /* Only a write still under way at a reset can carry a version newer than the
     current one, and memory then keeps it */
  if (version > entry->version) entry->version = version;
}

/* With nothing in flight, a line that no agent holds dirty is current in memory */
int sph_model_check_idle(void) {
  int found = 0;
  char expected[48];
  char seen[48];
  for (size_t i = 0; i < table_size; i++) {
    line_entry_t *entry = &table[i];
    int dirty = 0;
    if (!entry->used) continue;
    for (int a = 0; a < agents; a++) {
      if (entry->state[a] == STATE_M || entry->state[a] == STATE_O) dirty = 1;
    }
    if (!dirty && entry->mem_version != entry->version) {
      snprintf(expected, sizeof(expected), "version %lld", (long long)entry->version);
      snprintf(seen, sizeof(seen), "version %lld", (long long)entry->mem_version);
      violation(-1, entry->line, "clean line in memory", expected, seen);
      found++;
    }
  }
  return found;
}

int sph_model_state(int agent, long long line) {
  if (agent < 0 || agent >= agents) return -1;
  return lookup((uint64_t)line)->state[agent];
}

int sph_model_holders(long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  int holders = 0;
  for (int a = 0; a < agents; a++) {
    if (entry->state[a] != STATE_I) holders++;
  }
  return holders;
}

int sph_model_errors(void) { return (int)errors; }

void sph_home_report(void);

void sph_model_report(void) {
  printf("sph_model: %zu lines, %ld state changes, %ld stores, %ld data checks, %ld memory writes, "
         "%ld errors\n",
         table_used, state_changes, stores, checks, mem_writes, errors);
  if (atomics || io_writes || io_reads) {
    printf("sph_model: %ld atomics, %ld I/O writes, %ld I/O reads\n", atomics, io_writes, io_reads);
  }
  sph_home_report();
}

/* ------------------------------------------------------------------------ */
/* Home directory: what the slice must record per line, and the snoops and
   completions that follow from it */

enum { MODE_EXACT = 1, MODE_COUNT = 2, MODE_EITHER = 3 };
enum { ROLE_OWNER = 1, ROLE_SHARER = 2 };
enum { TXN_REQUEST = 1, TXN_SLOT = 2 };
enum { OP_FETCH_SHARED = 0, OP_FETCH_OWNED = 1, OP_UPGRADE = 2, OP_DROP = 3, OP_ATOMIC = 4 };

/* I/O accesses have no request code, so the model gives them these */
enum { OP_IO_READ = 5, OP_IO_WRITE = 6, OP_IO_WRITE_FULL = 7 };
enum { SNP_FWD_SHARED = 0, SNP_FWD_OWNED = 1, SNP_KILL = 2, SNP_KILL_ALL = 3, SNP_RECALL = 4,
       SNP_RECOVER = 5, SNP_COPY = 6 };
enum { ANS_SNOOP_ACK = 0, ANS_FWD_DONE = 1, ANS_SNOOP_DATA = 3 };
enum { COMP_FILL = 0, COMP_UPGRADED = 1, COMP_FORWARD = 2, COMP_ATOMIC_OLD = 3 };

/* Completion kinds as a mask */
#define C_FILL_S (1u << 0)
#define C_FILL_E (1u << 1)
#define C_FILL_M (1u << 2)
#define C_FWD_S (1u << 3)
#define C_FWD_M (1u << 4)
#define C_UPGRADED (1u << 5)
#define C_ATOMIC (1u << 6)
#define C_WRONG (1u << 7)

#define MAX_HIDS 256
#define MAX_POSSIBLE_EVICTIONS 10
#define EVICTION_LOG 64
#define BIT(a) (1ULL << (a))

typedef struct eviction_log {
  int count;
  int agent[EVICTION_LOG];
  int role[EVICTION_LOG];
  int64_t arrived[EVICTION_LOG];
  int64_t settled[EVICTION_LOG];
} eviction_log_t;

typedef struct home_txn {
  int kind;
  int hid;
  int identified;
  int agent;
  int txn;
  int op;
  int64_t first_cycle;
  dir_t start;
  int modes;
  int mode_before;
  int ev_count;
  int ev_agent[EVICTION_LOG];
  int ev_role[EVICTION_LOG];
  int8_t snoop_op[MAX_AGENTS];
  uint64_t snooped;
  uint64_t answered;
  uint64_t evicted;
  uint64_t evicted_owing;
  uint64_t answered_at_completion;
  uint64_t evicted_at_completion;
  unsigned completion;
  int done_ack;
  int endable;
  uint64_t became_sharer;
  int64_t became_cycle;
  int granted_exclusive;
  int failed;
  int recover;
  int io_id;

  /* Stash phase of a stashed I/O write; ended_once keeps a reopened
     transaction from counting its end twice */
  int stash_state;
  int stash_target;
  int stash_io_id;
  int ended_once;

  /* Coverage */
  uint8_t owner_state[MAX_AGENTS];
  int8_t answer_state[MAX_AGENTS];
  uint64_t data_answers;
  dir_t decision;
  int decision_mode;
  int slot_counted;
  int victim;
  int slot_wait;
  int ways_busy;
} home_txn_t;

typedef struct {
  int line_valid;
  uint64_t line;
  int op;
  int64_t arrival;
  int victim;
  int slot_wait;
  int ways_busy;
} request_t;

static int home_trackers = 64;
static int home_slot_base = 64;
static int home_done_base = 68;
static int home_ids = 84;
static int home_pointer_mode = 1;
static int home_max_pointers = 4;
static int64_t now;
static int64_t sf_sweep;

static request_t requests[MAX_AGENTS][256];
static uint64_t snoop_line[MAX_AGENTS][MAX_HIDS];
static uint8_t snoop_open[MAX_AGENTS][MAX_HIDS];

static long home_errors;
static long home_snoops;
static long home_completions;
static long home_checked;
static long home_unchecked;
static long sf_entries;
static long sf_count_entries;

static int popcount64(uint64_t value) { return __builtin_popcountll(value); }

static dir_t matched_dir;
static int matched_mode;
static void cover_request_open(line_entry_t *entry, request_t *request, int resend);
static void cover_request_close(line_entry_t *entry, request_t *request);
static void cover_txn_start(line_entry_t *entry, home_txn_t *txn);
static void cover_txn_end(line_entry_t *entry, home_txn_t *txn, int complete);
static void cover_recover(line_entry_t *entry);
static void cover_reset(void);
static void io_claim(line_entry_t *entry, home_txn_t *txn);
static void io_copy(line_entry_t *entry, home_txn_t *txn);
static void io_before_completion(line_entry_t *entry, home_txn_t *txn, int agent, int tag, int op,
                                 unsigned completion);
static void io_boundary(line_entry_t *entry);
static void io_txn_ended(line_entry_t *entry, const home_txn_t *txn);
static void io_clear(line_entry_t *entry);
static void io_report(void);
static void io_stash_first(line_entry_t *entry, const home_txn_t *txn);
static void stash_settle(line_entry_t *entry, int hid);
static void stash_reset(void);
static void stash_report(void);

/* Stash outcome of a stashed I/O write, kept both in its access and in the
   transaction that serves it */
enum { STASH_NONE = 0, STASH_OPEN = 1, STASH_SNOOPED = 2, STASH_ACCEPTED = 3, STASH_FILLED = 4, STASH_DONE = 5,
       STASH_DECLINED = 6, STASH_DROPPED = 7 };

/* Snoop filter geometry and the sets and lines whose entries were lost */
#define SF_SETS 4096
#define KIND_SHARED_ALL 3
static int geometry_slice_bits;
static uint8_t recover_sets[SF_SETS];
static int sweep_retired[SF_SETS];
static int sweep_untracked[SF_SETS];
static long sf_shared_all;
static long recover_unexpected;

static int set_of(uint64_t line) { return (int)((line >> geometry_slice_bits) & (SF_SETS - 1)); }

static void dir_text(dir_t dir, char *text, size_t size) {
  size_t used = (size_t)snprintf(text, size, "owner ");
  if (dir.owner < 0) used += (size_t)snprintf(text + used, size - used, "none");
  else used += (size_t)snprintf(text + used, size - used, "%d", dir.owner);
  used += (size_t)snprintf(text + used, size - used, " sharers {");
  for (int a = 0; a < agents && used + 8 < size; a++) {
    if (dir.sharers & BIT(a)) used += (size_t)snprintf(text + used, size - used, " %d", a);
  }
  snprintf(text + used, size - used, " }");
}

static void home_error(const line_entry_t *entry, const char *what, const char *detail) {
  home_errors++;
  errors++;
  printf("sph_model: ERROR home line 0x%llx cycle %lld: %s%s%s\n", (unsigned long long)entry->line,
         (long long)now, what, detail[0] ? ": " : "", detail);
  fflush(stdout);
}

static void dir_remove(dir_t *dir, int agent) {
  if (dir->owner == agent) dir->owner = -1;
  dir->sharers &= ~BIT(agent);
}

static dir_t dir_with(dir_t dir, int agent, int role) {
  if (role == ROLE_OWNER) {
    dir.owner = agent;
    dir.sharers &= ~BIT(agent);
  } else {
    dir.sharers |= BIT(agent);
  }
  return dir;
}

/* Snoops and completions that a decision on dir must give */
static void home_plan(dir_t dir, int mode, int kind, int requester, int op, int8_t plan[],
                      unsigned *completions) {
  uint64_t sharers = dir.sharers;
  int owner = dir.owner;
  int count_mode = (mode == MODE_COUNT) && home_pointer_mode && sharers != 0;

  for (int a = 0; a < agents; a++) plan[a] = -1;
  *completions = 0;

  if (kind == TXN_SLOT) {
    if (owner >= 0) plan[owner] = SNP_RECALL;
    for (int a = 0; a < agents; a++) {
      if (a == owner) continue;
      if (count_mode) plan[a] = SNP_KILL_ALL;
      else if (sharers & BIT(a)) plan[a] = SNP_KILL;
    }
    return;
  }

  /* The bridge reads from the owner alone, and a write takes every copy */
  if (op == OP_IO_READ) {
    if (owner >= 0) plan[owner] = SNP_COPY;
    return;
  }
  if (op == OP_IO_WRITE || op == OP_IO_WRITE_FULL) {
    if (owner >= 0) plan[owner] = op == OP_IO_WRITE_FULL ? SNP_KILL : SNP_RECALL;
    for (int a = 0; a < agents; a++) {
      if (a == owner) continue;
      if (count_mode) plan[a] = SNP_KILL_ALL;
      else if (sharers & BIT(a)) plan[a] = SNP_KILL;
    }
    return;
  }

  /* An upgrader no longer listed is served as fetch-owned */
  if (op == OP_UPGRADE && !count_mode && owner != requester && !(sharers & BIT(requester))) {
    op = OP_FETCH_OWNED;
  }
  if (op != OP_UPGRADE && op != OP_ATOMIC) {
    if (owner == requester) owner = -1;
    sharers &= ~BIT(requester);
  }

  switch (op) {
    case OP_FETCH_SHARED:
      if (owner >= 0) {
        plan[owner] = SNP_FWD_SHARED;
        *completions = C_FWD_S | C_FILL_S;
      } else {
        *completions = sharers ? C_FILL_S : C_FILL_E;
      }
      break;
    case OP_FETCH_OWNED:
      if (count_mode) {
        if (owner >= 0) plan[owner] = SNP_RECALL;
        for (int a = 0; a < agents; a++) {
          if (a != owner && a != requester) plan[a] = SNP_KILL_ALL;
        }
        *completions = C_FILL_M;
      } else if (owner >= 0 && !sharers) {
        plan[owner] = SNP_FWD_OWNED;
        *completions = C_FWD_M | C_FILL_M;
      } else {
        if (owner >= 0) plan[owner] = SNP_RECALL;
        for (int a = 0; a < agents; a++) {
          if (sharers & BIT(a)) plan[a] = SNP_KILL;
        }
        *completions = C_FILL_M;
      }
      break;
    case OP_UPGRADE:
      if (count_mode && owner == requester) {
        for (int a = 0; a < agents; a++) {
          if (a != requester) plan[a] = SNP_KILL_ALL;
        }
        *completions = C_UPGRADED;
      } else if (count_mode) {
        if (owner >= 0) plan[owner] = SNP_RECALL;
        for (int a = 0; a < agents; a++) {
          if (a != owner) plan[a] = SNP_KILL_ALL;
        }
        *completions = C_FILL_M;
      } else {
        if (owner >= 0 && owner != requester) plan[owner] = SNP_KILL;
        for (int a = 0; a < agents; a++) {
          if ((sharers & BIT(a)) && a != requester) plan[a] = SNP_KILL;
        }
        *completions = C_UPGRADED;
      }
      break;
    case OP_ATOMIC:
      /* Every copy goes, the requester's own included */
      if (owner >= 0) plan[owner] = SNP_RECALL;
      for (int a = 0; a < agents; a++) {
        if (a == owner) continue;
        if (count_mode) plan[a] = SNP_KILL_ALL;
        else if (sharers & BIT(a)) plan[a] = SNP_KILL;
      }
      *completions = C_ATOMIC;
      break;
    default:
      break;
  }
}

/* After a lost directory field every agent gets recover, and the request is
   served as on an invalid entry once each of them has answered */
static int recover_consistent(const home_txn_t *txn, int final) {
  uint64_t all = agents >= 64 ? ~0ULL : BIT(agents) - 1;
  for (int a = 0; a < agents; a++) {
    if (txn->snoop_op[a] >= 0 && txn->snoop_op[a] != SNP_RECOVER) return 0;
    if (final && txn->snoop_op[a] != SNP_RECOVER) return 0;
  }
  if (txn->kind == TXN_REQUEST && txn->completion) {
    unsigned allowed = txn->op == OP_FETCH_SHARED ? C_FILL_E : txn->op == OP_ATOMIC ? C_ATOMIC : C_FILL_M;
    if (!(txn->completion & allowed)) return 0;
    if (((txn->answered_at_completion | txn->evicted_at_completion) & all) != all) return 0;
  }
  return 1;
}

/* Is there a decision state (the start state with any of the possible
   evictions undone) and a mode that explains everything seen so far? */
static int home_consistent(const home_txn_t *txn, int final) {
  int8_t plan[MAX_AGENTS];
  unsigned completions;
  int subsets = 1 << txn->ev_count;

  if (txn->recover) return recover_consistent(txn, final);

  for (int subset = 0; subset < subsets; subset++) {
    dir_t dir = txn->start;
    for (int e = 0; e < txn->ev_count; e++) {
      if (subset & (1 << e)) dir = dir_with(dir, txn->ev_agent[e], txn->ev_role[e]);
    }
    for (int mode = MODE_EXACT; mode <= MODE_COUNT; mode++) {
      int ok = 1;
      uint64_t holders;
      if (!(txn->modes & mode)) continue;
      home_plan(dir, mode, txn->kind, txn->agent, txn->op, plan, &completions);

      /* Every snoop sent is planned, and at the end every planned one was sent */
      for (int a = 0; a < agents && ok; a++) {
        if (txn->snoop_op[a] >= 0 && txn->snoop_op[a] != plan[a]) ok = 0;
        if (final && plan[a] >= 0 && txn->snoop_op[a] != plan[a]) ok = 0;
      }
      if (!ok) continue;

      /* The completion is the planned kind, and a completion from the home
         waits for every listed holder it snooped */
      if (txn->kind == TXN_REQUEST && txn->completion) {
        if (!(completions & txn->completion)) continue;
        if (txn->completion & (C_FILL_S | C_FILL_M | C_UPGRADED | C_ATOMIC)) {
          holders = dir.sharers | (dir.owner >= 0 ? BIT(dir.owner) : 0);
          for (int a = 0; a < agents && ok; a++) {
            if ((a == txn->agent && txn->op != OP_ATOMIC) || !(holders & BIT(a)) || plan[a] < 0) continue;
            if (!(txn->answered_at_completion & BIT(a)) && !(txn->evicted_at_completion & BIT(a))) {
              ok = 0;
            }
          }
          if (!ok) continue;
        }
      }
      matched_dir = dir;
      matched_mode = mode;
      return 1;
    }
  }
  return 0;
}

static void txn_text(const home_txn_t *txn, char *text, size_t size) {
  static const char *op_names[] = {"fetch-shared", "fetch-owned", "upgrade", "drop", "atomic",
                                   "I/O read", "partial I/O write", "full I/O write"};
  static const char *snoop_names[] = {"fwd-shared", "fwd-owned", "kill", "kill-all", "recall", "recover", "copy"};
  char start[MAX_AGENTS * 4 + 64];
  size_t used;
  dir_text(txn->start, start, sizeof(start));
  if (txn->kind == TXN_SLOT) {
    used = (size_t)snprintf(text, size, "slot hid %d, directory %s", txn->hid, start);
  } else {
    used = (size_t)snprintf(text, size, "%s from agent %d txn %d (hid %d), directory %s%s",
                            (txn->identified && txn->op >= 0 && txn->op < 8) ? op_names[txn->op] : "request", txn->agent, txn->txn,
                            txn->hid, start, txn->modes == MODE_COUNT ? " in count mode" :
                            txn->modes == MODE_EITHER ? " in pointer or count mode" : "");
  }
  if (txn->ev_count) {
    used += (size_t)snprintf(text + used, size - used, ", maybe also");
    for (int e = 0; e < txn->ev_count && used + 24 < size; e++) {
      used += (size_t)snprintf(text + used, size - used, " %d(%s)", txn->ev_agent[e],
                               txn->ev_role[e] == ROLE_OWNER ? "owner" : "sharer");
    }
  }
  used += (size_t)snprintf(text + used, size - used, "; snoops");
  for (int a = 0; a < agents && used + 24 < size; a++) {
    if (txn->snoop_op[a] >= 0) {
      used += (size_t)snprintf(text + used, size - used, " %s->%d", snoop_names[txn->snoop_op[a] % 7], a);
    }
  }
  if (!txn->snooped) used += (size_t)snprintf(text + used, size - used, " none");
  if (txn->completion) snprintf(text + used, size - used, "; completion mask 0x%x", txn->completion);
}

static void txn_check(line_entry_t *entry, home_txn_t *txn, int final, const char *what) {
  char text[1024];
  if (txn->failed) return;
  if (txn->kind == TXN_REQUEST && !txn->identified) return;
  if (txn->ev_count > MAX_POSSIBLE_EVICTIONS) {
    if (final) home_unchecked++;
    return;
  }
  if (!home_consistent(txn, final)) {
    txn->failed = 1;
    txn_text(txn, text, sizeof(text));
    home_error(entry, what, text);
  } else if (final) {
    home_checked++;
  }
}

/* Cycles by which a drop seen at the port may still be applied ahead of an
   answer seen earlier */
#define DROP_SKEW 8

/* Mode of the stored entry once the transaction has written it. The entry
   enters count mode as soon as it lists a fifth sharer, at the decision (the
   requester of a shared fill) or at an old owner's forward-done S, and a later
   drop only lowers the count. Every drop seen after the transaction's first
   snoop or completion came after its decision. Drops seen before may have come
   before it, and so may a drop seen just after an answer. */
static int mode_after(const home_txn_t *txn, const line_entry_t *entry) {
  int sharers = popcount64(entry->home.sharers);
  uint64_t listed = txn->start.sharers;
  uint64_t maybe = 0;
  int dropped_before_add = 0;
  int low;
  int high;
  if (!home_pointer_mode || sharers == 0) return MODE_EXACT;
  if (sharers > home_max_pointers) return MODE_COUNT;
  if (txn->kind == TXN_SLOT || txn->granted_exclusive) return MODE_EXACT;
  if (txn->mode_before != MODE_EXACT) return txn->mode_before;

  if (txn->completion & (C_FILL_S | C_FWD_S)) listed |= BIT(txn->agent);
  for (int e = 0; e < txn->ev_count; e++) {
    if (txn->ev_role[e] == ROLE_SHARER) maybe |= BIT(txn->ev_agent[e]);
  }
  if (txn->became_sharer && entry->evictions) {
    const eviction_log_t *log = entry->evictions;
    for (int e = 0; e < log->count; e++) {
      if (log->arrived[e] >= txn->first_cycle && log->arrived[e] < txn->became_cycle + DROP_SKEW) {
        dropped_before_add = 1;
      }
    }
  }
  low = popcount64(dropped_before_add ? listed : (listed | txn->became_sharer));
  high = popcount64(listed | maybe | txn->became_sharer);
  if (low > home_max_pointers) return MODE_COUNT;
  return high > home_max_pointers ? MODE_EITHER : MODE_EXACT;
}

/* A transaction can end once it has everything the slice waits for. The
   state at that point is where the next transaction on the line starts. */
static void txn_update(line_entry_t *entry) {
  home_txn_t *txn = entry->txn;
  int endable;
  if (!txn) return;
  endable = (txn->answered == txn->snooped);
  if (txn->kind == TXN_REQUEST) {
    endable = endable && txn->identified && (txn->op >= OP_IO_READ || (txn->completion && txn->done_ack));
  }
  if (txn->stash_state >= STASH_SNOOPED && txn->stash_state <= STASH_FILLED) endable = 0;
  if (endable && txn->ev_count <= MAX_POSSIBLE_EVICTIONS) {
    endable = home_consistent(txn, 1);
  }
  if (endable && !txn->endable) {
    entry->base = entry->home;
    entry->base_cycle = now;
    entry->mode = mode_after(txn, entry);
    entry->base_mode = entry->mode;
    if (!txn->ended_once) {
      cover_txn_end(entry, txn, 1);
      if (txn->kind == TXN_REQUEST && txn->op >= OP_IO_READ) io_txn_ended(entry, txn);
    }
    txn->ended_once = 1;
    io_boundary(entry);
  }
  txn->endable = endable;
}

static void txn_close(line_entry_t *entry, const char *reason) {
  home_txn_t *txn = entry->txn;
  char text[1024];
  if (!txn) return;
  if (txn->kind == TXN_REQUEST && !txn->identified) io_claim(entry, txn);
  if (!txn->endable) cover_txn_end(entry, txn, 0);
  if (txn->endable) {
    txn_check(entry, txn, 1, "transaction ended without its planned snoops or completion");
  } else {
    if (!txn->failed) {
      txn_text(txn, text, sizeof(text));
      home_error(entry, reason, text);
    }

    /* Carry on from the state as it stands */
    entry->base = entry->home;
    entry->base_cycle = now;
    entry->base_mode = entry->mode;
  }
  free(txn);
  entry->txn = NULL;
}

/* A new transaction starts from the state at the end of the previous one,
   and every eviction not settled by then may or may not be in its decision */
static home_txn_t *txn_start(line_entry_t *entry, int kind, int hid) {
  home_txn_t *txn;
  eviction_log_t *log = entry->evictions;
  txn_close(entry, "line given to a new transaction before the previous one ended");
  txn = (home_txn_t *)calloc(1, sizeof(home_txn_t));
  if (!txn) {
    fprintf(stderr, "sph_model: out of memory\n");
    exit(2);
  }
  txn->kind = kind;
  txn->hid = hid;
  txn->agent = -1;
  txn->txn = -1;
  txn->op = -1;
  txn->first_cycle = now;
  txn->start = entry->base;
  txn->mode_before = entry->base_mode;
  txn->modes = entry->base_mode;
  for (int a = 0; a < MAX_AGENTS; a++) txn->snoop_op[a] = -1;
  cover_txn_start(entry, txn);
  if (log) {
    int kept = 0;
    for (int e = 0; e < log->count; e++) {
      int settled_early = log->settled[e] >= 0 && log->settled[e] < entry->base_cycle;
      if (settled_early) continue;
      if (txn->ev_count < EVICTION_LOG) {
        txn->ev_agent[txn->ev_count] = log->agent[e];
        txn->ev_role[txn->ev_count] = log->role[e];
        txn->ev_count++;
      }
      dir_remove(&txn->start, log->agent[e]);
      log->agent[kept] = log->agent[e];
      log->role[kept] = log->role[e];
      log->arrived[kept] = log->arrived[e];
      log->settled[kept] = log->settled[e];
      kept++;
    }
    log->count = kept;
  }
  entry->txn = txn;
  return txn;
}

static void home_reset(void) {
  for (size_t i = 0; i < table_size; i++) {
    line_entry_t *entry = &table[i];
    if (!entry->used) continue;
    free(entry->txn);
    free(entry->evictions);
    entry->txn = NULL;
    entry->evictions = NULL;
    entry->home.owner = -1;
    entry->home.sharers = 0;
    entry->base = entry->home;
    entry->mode = MODE_EXACT;
    entry->base_mode = MODE_EXACT;
    entry->base_cycle = -1;
    io_clear(entry);
    entry->recover_allowed = 0;
    entry->stray_expected = 0;
  }
  memset(requests, 0, sizeof(requests));
  memset(snoop_open, 0, sizeof(snoop_open));
  memset(recover_sets, 0, sizeof(recover_sets));
  cover_reset();
  stash_reset();
}

void sph_home_config(int num_trackers, int slot_base, int done_base, int num_ids, int pointer_mode,
                     int max_pointers) {
  home_trackers = num_trackers;
  home_slot_base = slot_base;
  home_done_base = done_base;
  home_ids = num_ids < MAX_HIDS ? num_ids : MAX_HIDS;
  home_pointer_mode = pointer_mode;
  home_max_pointers = max_pointers;
}

void sph_home_tick(long long cycle) { now = cycle; }

void sph_home_request(int agent, int txn, int op, long long line) {
  request_t *request;
  int resend;
  if (agent < 0 || agent >= agents) return;
  request = &requests[agent][txn & 255];
  resend = request->line_valid && request->line == (uint64_t)line;
  if (request->line_valid && !resend) cover_request_close(lookup(request->line), request);
  request->line_valid = 1;
  request->line = (uint64_t)line;
  request->op = op;
  cover_request_open(lookup((uint64_t)line), request, resend);
}

void sph_home_evict(int agent, long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  eviction_log_t *log;
  int role = 0;
  char detail[160];
  if (agent < 0 || agent >= agents) return;
  if (entry->home.owner == agent) role = ROLE_OWNER;
  else if (entry->home.sharers & BIT(agent)) role = ROLE_SHARER;
  else if (entry->stray_expected & BIT(agent)) entry->stray_expected &= ~BIT(agent);
  else {
    dir_text(entry->home, detail, sizeof(detail));
    home_error(entry, "eviction from an agent the home does not list", detail);
  }
  dir_remove(&entry->home, agent);
  if (!entry->home.sharers) entry->mode = MODE_EXACT;
  if (!entry->evictions) {
    entry->evictions = (eviction_log_t *)calloc(1, sizeof(eviction_log_t));
    if (!entry->evictions) exit(2);
  }
  log = entry->evictions;
  if (role && log->count < EVICTION_LOG) {
    log->agent[log->count] = agent;
    log->role[log->count] = role;
    log->arrived[log->count] = now;
    log->settled[log->count] = -1;
    log->count++;
  }
  if (entry->txn) {
    entry->txn->evicted |= BIT(agent);
    if ((entry->txn->snooped & ~entry->txn->answered) & BIT(agent)) entry->txn->evicted_owing |= BIT(agent);
  }
  txn_update(entry);
  if (!entry->txn || entry->txn->endable) io_boundary(entry);
}

void sph_home_drop_ack(int agent, long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  eviction_log_t *log = entry->evictions;
  if (!log) return;
  for (int e = 0; e < log->count; e++) {
    if (log->agent[e] == agent && log->settled[e] < 0) {
      log->settled[e] = now;
      break;
    }
  }
}

/* A recover broadcast is expected only on a line or in a set whose entry was lost */
static void recover_begin(line_entry_t *entry, home_txn_t *txn) {
  char detail[64];
  txn->recover = 1;
  entry->recovers++;
  cover_recover(entry);
  if (recover_sets[set_of(entry->line)]) return;
  if (entry->recover_allowed > 0) {
    entry->recover_allowed--;
    return;
  }
  recover_unexpected++;
  snprintf(detail, sizeof(detail), "set 0x%03x", set_of(entry->line));
  home_error(entry, "recover without a lost directory entry", detail);
}

void sph_home_snoop(int dst, int hid, int op, long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  home_txn_t *txn = entry->txn;
  int kind;
  char detail[96];
  if (dst < 0 || dst >= agents || hid < 0 || hid >= MAX_HIDS) return;
  home_snoops++;
  snoop_line[dst][hid] = (uint64_t)line;
  snoop_open[dst][hid]++;
  if (hid < home_trackers) {
    kind = TXN_REQUEST;
  } else if (hid >= home_slot_base && hid < home_done_base) {
    kind = TXN_SLOT;
  } else {
    snprintf(detail, sizeof(detail), "hid %d to agent %d", hid, dst);
    home_error(entry, "snoop names neither a tracker nor a back-invalidation slot", detail);
    return;
  }

  /* Same transaction unless that one is complete and cannot owe this snoop */
  if (!txn || txn->hid != hid || txn->kind != kind || txn->snoop_op[dst] >= 0 ||
      (kind == TXN_REQUEST && txn->endable)) {
    stash_settle(entry, hid);
    txn = txn_start(entry, kind, hid);
  }

  /* A first-phase snoop that follows the stash snoop could take the stashed copy */
  if (txn->stash_state >= STASH_SNOOPED && txn->stash_target == dst) {
    snprintf(detail, sizeof(detail), "hid %d to agent %d after its stash snoop", hid, dst);
    home_error(entry, "first-phase snoop to the stash target", detail);
  }
  txn->snoop_op[dst] = (int8_t)op;
  txn->snooped |= BIT(dst);
  if (op == SNP_RECOVER && !txn->recover) recover_begin(entry, txn);
  if (op == SNP_COPY && txn->kind == TXN_REQUEST && !txn->identified) io_copy(entry, txn);
  txn_check(entry, txn, 0, "snoop the directory does not call for");
  txn_update(entry);
}

void sph_home_answer(int agent, int hid, int kind, int state) {
  line_entry_t *entry;
  home_txn_t *txn;
  int op;
  if (agent < 0 || agent >= agents || hid < 0 || hid >= MAX_HIDS || !snoop_open[agent][hid]) return;
  snoop_open[agent][hid]--;
  entry = lookup(snoop_line[agent][hid]);
  txn = entry->txn;
  if (!txn || txn->hid != hid || !(txn->snooped & BIT(agent))) return;
  op = txn->snoop_op[agent];
  txn->answered |= BIT(agent);
  txn->answer_state[agent] = (int8_t)state;
  if (kind == ANS_SNOOP_DATA && state != STATE_I) txn->data_answers |= BIT(agent);

  /* The target's state after answering. One that dropped its copy while it
     owed the answer ends unlisted, whatever the answer says. */
  if (txn->evicted_owing & BIT(agent)) {
    dir_remove(&entry->home, agent);
  } else if (op == SNP_FWD_SHARED && state == STATE_O) {
    entry->home.owner = agent;
  } else if (op == SNP_FWD_SHARED && state == STATE_S) {
    dir_remove(&entry->home, agent);
    entry->home.sharers |= BIT(agent);
    txn->became_sharer |= BIT(agent);
    txn->became_cycle = now;
  } else if (op != SNP_COPY) {
    dir_remove(&entry->home, agent);
  }
  (void)kind;
  txn_update(entry);
}

void sph_home_completion(int agent, int txn_tag, int kind, int state, long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  home_txn_t *txn = entry->txn;
  request_t *request;
  unsigned completion = 0;
  if (agent < 0 || agent >= agents) return;
  request = &requests[agent][txn_tag & 255];
  if (!request->line_valid || request->line != (uint64_t)line) return;
  home_completions++;

  if (kind == COMP_ATOMIC_OLD) completion = state == STATE_I ? C_ATOMIC : C_WRONG;
  else if (kind == COMP_UPGRADED) completion = C_UPGRADED;
  else if (kind == COMP_FORWARD) completion = (state == STATE_M) ? C_FWD_M : C_FWD_S;
  else if (state == STATE_S) completion = C_FILL_S;
  else if (state == STATE_E) completion = C_FILL_E;
  else completion = C_FILL_M;

  if (txn && txn->kind == TXN_REQUEST && !txn->identified) {
    io_before_completion(entry, txn, agent, txn_tag & 255, request->op, completion);
  }
  if (!txn || txn->kind != TXN_REQUEST || txn->identified) {
    stash_settle(entry, -1);
    txn = txn_start(entry, TXN_REQUEST, -1);
  }
  txn->identified = 1;
  txn->agent = agent;
  txn->txn = txn_tag & 255;
  txn->op = request->op;
  txn->completion = completion;
  txn->answered_at_completion = txn->answered;
  txn->evicted_at_completion = txn->evicted;
  for (int e = 0; e < txn->ev_count; e++) txn->evicted_at_completion |= BIT(txn->ev_agent[e]);

  /* Directory after the grant; an atomic leaves the line uncached */
  if (completion & (C_ATOMIC | C_WRONG)) {
    entry->home.owner = -1;
    entry->home.sharers = 0;
    txn->granted_exclusive = 1;
  } else if (completion & (C_FILL_E | C_FILL_M | C_FWD_M | C_UPGRADED)) {
    entry->home.owner = agent;
    entry->home.sharers = 0;
    txn->granted_exclusive = 1;
  } else {
    dir_remove(&entry->home, agent);
    entry->home.sharers |= BIT(agent);
  }
  txn_check(entry, txn, 0, "completion the directory does not call for");
  txn_update(entry);
}

void sph_home_done_ack(int agent, int txn_tag) {
  request_t *request;
  line_entry_t *entry;
  if (agent < 0 || agent >= agents) return;
  request = &requests[agent][txn_tag & 255];
  if (!request->line_valid) return;
  entry = lookup(request->line);
  request->line_valid = 0;
  cover_request_close(entry, request);
  if (entry->txn && entry->txn->identified && entry->txn->agent == agent &&
      entry->txn->txn == (txn_tag & 255)) {
    entry->txn->victim = request->victim;
    entry->txn->slot_wait = request->slot_wait;
    entry->txn->ways_busy = request->ways_busy;
    entry->txn->done_ack = 1;
    txn_update(entry);
  }
}

/* Quiet point: close every transaction, then compare the snoop filter's
   entries, given one call each, with the caches */
void sph_home_sf_begin(void) {
  sf_sweep++;
  memset(sweep_retired, 0, sizeof(sweep_retired));
  memset(sweep_untracked, 0, sizeof(sweep_untracked));
  for (size_t i = 0; i < table_size; i++) {
    if (table[i].used && table[i].txn) txn_close(&table[i], "transaction still open at a quiet point");
    if (table[i].used) stash_settle(&table[i], -2);
  }
}

static void cache_dir(const line_entry_t *entry, dir_t *dir) {
  dir->owner = -1;
  dir->sharers = 0;
  for (int a = 0; a < agents; a++) {
    int state = entry->state[a];
    if (state == STATE_M || state == STATE_O || state == STATE_E) dir->owner = a;
    if (state == STATE_S) dir->sharers |= BIT(a);
  }
}

/* kind: 1 exact, 2 count; sharers is the presence vector or the decoded pointers */
int sph_home_sf_entry(long long line, int bank, int way, int kind, int owner_valid, int owner,
                      long long sharers, int count) {
  line_entry_t *entry = lookup((uint64_t)line);
  dir_t caches;
  dir_t stored;
  char expected[MAX_AGENTS * 4 + 64];
  char seen[MAX_AGENTS * 4 + 96];
  long before = home_errors;

  sf_entries++;

  if (entry->sf_sweep == sf_sweep) {
    snprintf(seen, sizeof(seen), "second entry in bank %d way %d", bank, way);
    home_error(entry, "snoop filter lists the line twice", seen);
  }
  entry->sf_sweep = sf_sweep;
  if (kind == KIND_SHARED_ALL) {
    sf_shared_all++;
    return (int)(home_errors - before);
  }
  cache_dir(entry, &caches);
  stored.owner = owner_valid ? owner : -1;
  stored.sharers = (uint64_t)sharers;
  dir_text(caches, expected, sizeof(expected));

  if (kind == 2) {
    sf_count_entries++;
    if (stored.owner != caches.owner || count != popcount64(caches.sharers)) {
      snprintf(seen, sizeof(seen), "owner %d count %d in bank %d way %d", stored.owner, count, bank, way);
      home_error(entry, "snoop filter count entry does not match the caches", seen);
      printf("sph_model:   caches hold %s\n", expected);
    } else if (!(entry->mode & MODE_COUNT)) {
      snprintf(seen, sizeof(seen), "count entry with %d sharers in bank %d way %d", count, bank, way);
      home_error(entry, "snoop filter entry in count mode that should list its sharers", seen);
    }
  } else {
    if (stored.owner != caches.owner || stored.sharers != caches.sharers) {
      dir_text(stored, seen, sizeof(seen));
      home_error(entry, "snoop filter entry does not match the caches", seen);
      printf("sph_model:   caches hold %s (bank %d way %d)\n", expected, bank, way);
    } else if (entry->mode == MODE_COUNT) {
      snprintf(seen, sizeof(seen), "exact entry with %d sharers in bank %d way %d",
               popcount64(stored.sharers), bank, way);
      home_error(entry, "snoop filter entry should be in count mode", seen);
    }
  }
  return (int)(home_errors - before);
}

int sph_home_sf_end(void) {
  long before = home_errors;
  char text[MAX_AGENTS * 4 + 64];
  char home_text[MAX_AGENTS * 4 + 64];
  for (size_t i = 0; i < table_size; i++) {
    line_entry_t *entry = &table[i];
    dir_t caches;
    if (!entry->used) continue;
    cache_dir(entry, &caches);
    if ((caches.owner >= 0 || caches.sharers) && entry->sf_sweep != sf_sweep) {
      int set = set_of(entry->line);
      if (sweep_untracked[set] < sweep_retired[set]) {
        sweep_untracked[set]++;
      } else {
        dir_text(caches, text, sizeof(text));
        home_error(entry, "line held by caches has no snoop filter entry", text);
      }
    }
    if (caches.owner != entry->home.owner || caches.sharers != entry->home.sharers) {
      dir_text(caches, text, sizeof(text));
      dir_text(entry->home, home_text, sizeof(home_text));
      printf("sph_model:   caches hold %s\n", text);
      home_error(entry, "home state of the model differs from the caches", home_text);
    }
  }
  return (int)(home_errors - before);
}

int sph_home_errors(void) { return (int)home_errors; }

/* Lost entries. A retired way may have taken one held line of its set with
   it, and a directory double error leaves one line to be recovered. */
void sph_home_geometry(int slice_bits) { geometry_slice_bits = slice_bits; }

void sph_home_sf_retired(int set) { sweep_retired[set & (SF_SETS - 1)]++; }

void sph_home_allow_recover_line(long long line) { lookup((uint64_t)line)->recover_allowed++; }

void sph_home_allow_recover_set(int set) { recover_sets[set & (SF_SETS - 1)] = 1; }

int sph_home_recovers(long long line) { return lookup((uint64_t)line)->recovers; }

void sph_home_expect_stray(int agent, long long line) {
  if (agent >= 0 && agent < agents) lookup((uint64_t)line)->stray_expected |= BIT(agent);
}

void sph_home_report(void) {
  printf("sph_model: home %ld snoops, %ld completions, %ld transactions checked, %ld too uncertain, "
         "%ld snoop filter entries read (%ld in count mode), %ld home errors\n",
         home_snoops, home_completions, home_checked, home_unchecked, sf_entries, sf_count_entries,
         home_errors);
  io_report();
  stash_report();
  if (sf_shared_all || recover_unexpected) {
    printf("sph_model: %ld shared-by-all entries read, %ld unexpected recover broadcasts\n", sf_shared_all,
           recover_unexpected);
  }
  fflush(stdout);
}


/* ------------------------------------------------------------------------ */
/* Coverage hooks. Each request transaction that ends is classified by the
   request kind, the directory its decision saw and its outcome, and a few
   corner cases are flagged as events. The testbench pops both each cycle. */

enum { FOUND_INVALID = 0, FOUND_OWNER_M = 1, FOUND_OWNER_O = 2, FOUND_OWNER_E = 3, FOUND_POINTERS = 4,
       FOUND_COUNT = 5, FOUND_PRESENCE = 6, FOUND_SHARED_ALL = 7 };
enum { OUT_MEMORY = 0, OUT_RECALLED = 1, OUT_FORWARD = 2, OUT_UPGRADE = 3, OUT_VICTIM = 4, OUT_PARKED = 5 };
enum { EV_UPGRADE_LOST = 0, EV_UPGRADE_FROM_OWNER = 1, EV_ATOMIC_MODIFIED_ELSEWHERE = 2,
       EV_ATOMIC_MODIFIED_HOLDER = 3, EV_RECOVER_UPGRADER = 4, EV_RECOVER_DIRTY_FILL = 5,
       EV_RECOVER_RETIRED_SET = 6, EV_MISS_IN_BUSY_SET = 7, EV_PARKED_FOR_SLOT = 8 };

#define COVER_QUEUE 256

static int cover_ways = 16;
static int cover_slots = 4;
static int slots_active;
static int64_t slots_full_end = -1;
static int set_busy_lines[SF_SETS];
static unsigned cover_events;
static int cover_queue[COVER_QUEUE][3];
static int cover_head;
static int cover_count;
static long cover_dropped;

void sph_home_cover_config(int ways, int slots) {
  cover_ways = ways;
  cover_slots = slots;
}

/* I/O classes as the covergroup sees them, for the summary */
static long io_found_count[2][8];
static long io_outcome_count[2][6];

static void cover_push(int op, int found, int outcome) {
  int tail;
  if ((op == OP_IO_READ || op == OP_IO_WRITE) && found >= 0 && found < 8 && outcome >= 0 && outcome < 6) {
    io_found_count[op == OP_IO_WRITE][found]++;
    io_outcome_count[op == OP_IO_WRITE][outcome]++;
  }
  if (cover_count == COVER_QUEUE) {
    cover_dropped++;
    return;
  }
  tail = (cover_head + cover_count) % COVER_QUEUE;
  cover_queue[tail][0] = op;
  cover_queue[tail][1] = found;
  cover_queue[tail][2] = outcome;
  cover_count++;
}

int sph_home_cover_sample(int *op, int *found, int *outcome) {
  if (!cover_count) return 0;
  *op = cover_queue[cover_head][0];
  *found = cover_queue[cover_head][1];
  *outcome = cover_queue[cover_head][2];
  cover_head = (cover_head + 1) % COVER_QUEUE;
  cover_count--;
  return 1;
}

int sph_home_cover_events(void) {
  unsigned events = cover_events;
  cover_events = 0;
  return (int)events;
}

/* A line is busy for its set while a request on it is open (arrival to
   done-ack) or a back-invalidation slot works on it */
static int line_busy(const line_entry_t *entry) { return entry->open_requests > 0 || entry->slot_active; }

static void busy_change(line_entry_t *entry, int requests_delta, int slot_active) {
  int before = line_busy(entry);
  entry->open_requests += requests_delta;
  if (entry->open_requests < 0) entry->open_requests = 0;
  if (slot_active >= 0) entry->slot_active = slot_active;
  set_busy_lines[set_of(entry->line)] += line_busy(entry) - before;
}

/* Every other way of the set may be held when as many other lines of the set
   are busy, so a miss then has to park until one is released */
static void cover_request_open(line_entry_t *entry, request_t *request, int resend) {
  int others = set_busy_lines[set_of(entry->line)] - line_busy(entry);
  request->arrival = now;
  request->ways_busy = others >= cover_ways;
  if (!resend) {
    request->victim = 0;
    request->slot_wait = 0;
    busy_change(entry, 1, -1);
  }
}

static void cover_request_close(line_entry_t *entry, request_t *request) { busy_change(entry, -1, -1); (void)request; }

/* A slot's victim is charged to the latest open request of the victim's set
   that has none yet. Only fetches and upgrades install a line, so only they
   can need a victim. The request waited for a slot if every slot was busy
   after it arrived. */
static void cover_victim(const line_entry_t *entry) {
  request_t *chosen = NULL;
  int set = set_of(entry->line);
  for (int a = 0; a < agents; a++) {
    for (int t = 0; t < 256; t++) {
      request_t *request = &requests[a][t];
      if (!request->line_valid || request->victim || request->line == entry->line) continue;
      if (request->op != OP_FETCH_SHARED && request->op != OP_FETCH_OWNED && request->op != OP_UPGRADE) continue;
      if (set_of(request->line) != set) continue;
      if (!chosen || request->arrival > chosen->arrival) chosen = request;
    }
  }
  if (!chosen) return;
  chosen->victim = 1;
  chosen->slot_wait = slots_full_end >= chosen->arrival;
}

static void cover_txn_start(line_entry_t *entry, home_txn_t *txn) {
  memcpy(txn->owner_state, entry->held_state, sizeof(txn->owner_state));
  for (int a = 0; a < MAX_AGENTS; a++) txn->answer_state[a] = -1;
  if (txn->kind == TXN_SLOT) {
    cover_victim(entry);
    txn->slot_counted = 1;
    slots_active++;
    busy_change(entry, 0, 1);
  }
}

static int found_class(const home_txn_t *txn) {
  int owner = matched_dir.owner;
  if (txn->recover) return FOUND_SHARED_ALL;
  if (matched_mode == MODE_COUNT && home_pointer_mode && matched_dir.sharers) return FOUND_COUNT;
  if (owner >= 0) {
    if (txn->owner_state[owner] == STATE_M) return FOUND_OWNER_M;
    if (txn->owner_state[owner] == STATE_O) return FOUND_OWNER_O;
    return FOUND_OWNER_E;
  }
  if (matched_dir.sharers) return home_pointer_mode ? FOUND_POINTERS : FOUND_PRESENCE;
  return FOUND_INVALID;
}

static void cover_request_end(home_txn_t *txn) {
  int found;
  int outcome;
  int requester = txn->agent;
  uint64_t others = requester >= 0 ? txn->data_answers & ~BIT(requester) : txn->data_answers;

  if (txn->recover) {
    if (!recover_consistent(txn, 1)) return;
  } else if (!home_consistent(txn, 1)) {
    return;
  }
  found = found_class(txn);
  if (txn->completion & (C_FWD_S | C_FWD_M)) outcome = OUT_FORWARD;
  else if (txn->completion & C_UPGRADED) outcome = OUT_UPGRADE;
  else outcome = txn->data_answers ? OUT_RECALLED : OUT_MEMORY;
  cover_push(txn->op == OP_IO_WRITE_FULL ? OP_IO_WRITE : txn->op, found, outcome);
  if (txn->victim) cover_push(txn->op, found, OUT_VICTIM);
  if (txn->victim && txn->slot_wait) {
    cover_push(txn->op, found, OUT_PARKED);
    cover_events |= 1u << EV_PARKED_FOR_SLOT;
  }
  if (txn->ways_busy && found == FOUND_INVALID && txn->op != OP_ATOMIC) {
    cover_push(txn->op, found, OUT_PARKED);
    cover_events |= 1u << EV_MISS_IN_BUSY_SET;
  }

  if (txn->op == OP_UPGRADE) {
    if (!txn->recover && (txn->completion & (C_FILL_M | C_FWD_M))) cover_events |= 1u << EV_UPGRADE_LOST;
    if (!txn->recover && txn->completion == C_UPGRADED && matched_dir.owner == requester) {
      cover_events |= 1u << EV_UPGRADE_FROM_OWNER;
    }
    if (txn->recover && txn->completion == C_FILL_M && txn->answer_state[requester] > STATE_I) {
      cover_events |= 1u << EV_RECOVER_UPGRADER;
    }
  }
  if (txn->op == OP_ATOMIC) {
    for (int a = 0; a < agents; a++) {
      if (!(txn->data_answers & BIT(a)) || txn->answer_state[a] != STATE_M) continue;
      cover_events |= 1u << (a == requester ? EV_ATOMIC_MODIFIED_HOLDER : EV_ATOMIC_MODIFIED_ELSEWHERE);
    }
  }
  if (txn->op == OP_FETCH_SHARED && txn->recover && txn->completion == C_FILL_E) {
    for (int a = 0; a < agents; a++) {
      if ((others & BIT(a)) && (txn->answer_state[a] == STATE_M || txn->answer_state[a] == STATE_O)) {
        cover_events |= 1u << EV_RECOVER_DIRTY_FILL;
      }
    }
  }
}

/* complete is 0 for a transaction cut off by a reset, a quiet point or a
   model error, which only gives its slot back */
static void cover_txn_end(line_entry_t *entry, home_txn_t *txn, int complete) {
  if (txn->kind == TXN_SLOT && txn->slot_counted) {
    txn->slot_counted = 0;
    if (slots_active == cover_slots) slots_full_end = now;
    if (slots_active > 0) slots_active--;
    busy_change(entry, 0, 0);
  }
  if (complete && txn->kind == TXN_REQUEST && txn->identified && !txn->failed &&
      txn->ev_count <= MAX_POSSIBLE_EVICTIONS) {
    cover_request_end(txn);
  }
}

static void cover_recover(line_entry_t *entry) {
  if (recover_sets[set_of(entry->line)]) cover_events |= 1u << EV_RECOVER_RETIRED_SET;
}

static void cover_reset(void) {
  for (size_t i = 0; i < table_size; i++) {
    table[i].open_requests = 0;
    table[i].slot_active = 0;
  }
  memset(set_busy_lines, 0, sizeof(set_busy_lines));
  slots_active = 0;
  slots_full_end = -1;
  cover_count = 0;
  cover_events = 0;
}

/* ------------------------------------------------------------------------ */
/* I/O accesses at the home. A bridge transaction has no request on the agent
   links, so each supported access accepted at the I/O port waits on its line
   until a transaction there is matched to it by its snoops, or until its
   response shows that it was served at a point where it needed no snoop. */

enum { IO_OPEN = 0, IO_SNOOPED = 1, IO_QUIET = 2, IO_UNSURE = 3 };

/* Served accesses are kept this long, in case a later transaction turns out to be theirs */
#define IO_KEEP_CYCLES 20000

typedef struct io_access {
  int id;
  int op;
  int data_handle;
  int64_t start;
  int64_t end;
  int64_t txn_first;
  int64_t eligible_last;
  int placed;
  int sure;
  int eligible;
  int found;
  int request_fit;
  int txn_hid;
  int stash_target;
  int stash_state;
  int stash_first;
  int partial_written;
  struct io_access *next;
} io_access_t;

static int io_ids;
static long io_snooped;
static long io_quiet;
static long io_unsure;
static long io_moved;

static io_access_t *io_find(const line_entry_t *entry, int id) {
  for (io_access_t *access = entry->io_queue; access; access = access->next) {
    if (access->id == id) return access;
  }
  return NULL;
}

static void io_clear(line_entry_t *entry) {
  while (entry->io_queue) {
    io_access_t *next = entry->io_queue->next;
    free(entry->io_queue);
    entry->io_queue = next;
  }
}

static void io_prune(line_entry_t *entry) {
  io_access_t **link = &entry->io_queue;
  while (*link) {
    io_access_t *access = *link;
    int stash_open = access->stash_state >= STASH_OPEN && access->stash_state <= STASH_FILLED;
    if (access->placed != IO_OPEN && access->end >= 0 && now - access->end > IO_KEEP_CYCLES && !stash_open) {
      *link = access->next;
      free(access);
    } else {
      link = &access->next;
    }
  }
}

/* Would the transaction's snoops, so far or in all, be the access's own? */
static int io_fits(home_txn_t *txn, const io_access_t *access, int final) {
  home_txn_t saved = *txn;
  int fits;
  if (txn->ev_count > MAX_POSSIBLE_EVICTIONS) return 1;
  txn->identified = 1;
  txn->agent = -1;
  txn->op = access->op;
  fits = home_consistent(txn, final);
  *txn = saved;
  return fits;
}

static int request_fits(home_txn_t *txn, int agent, int tag, int op, unsigned completion, int final) {
  home_txn_t saved = *txn;
  int fits;
  if (txn->ev_count > MAX_POSSIBLE_EVICTIONS) return 1;
  txn->identified = 1;
  txn->agent = agent;
  txn->txn = tag;
  txn->op = op;
  txn->completion = completion;
  txn->answered_at_completion = txn->answered;
  txn->evicted_at_completion = txn->evicted;
  for (int e = 0; e < txn->ev_count; e++) txn->evicted_at_completion |= BIT(txn->ev_agent[e]);
  fits = home_consistent(txn, final);
  *txn = saved;
  return fits;
}

/* The access a transaction can belong to, up to last if given. The bridge
   starts a line's accesses in the order it accepted them, so every open access
   ahead of the match must have been served earlier without a snoop. */
static int io_stash_filter = -1;

static io_access_t *io_candidate(const line_entry_t *entry, home_txn_t *txn, int final, int reads_only,
                                 const io_access_t *last) {
  for (io_access_t *access = entry->io_queue; access; access = access->next) {
    int open = access->placed == IO_OPEN;
    int movable = access->placed >= IO_QUIET && access->end >= txn->first_cycle;
    int fits_stash = 1;

    /* A stash snoop belongs to a write with a stash for its target that is
       still to come, which may have answered already without a snoop */
    if (io_stash_filter >= 0) {
      fits_stash = access->stash_target == io_stash_filter && access->stash_state == STASH_OPEN;
      if (fits_stash && access->placed >= IO_QUIET) movable = 1;
    }
    if (access->start > txn->first_cycle) return NULL;
    if ((open || movable) && fits_stash && (!reads_only || access->op == OP_IO_READ) &&
        io_fits(txn, access, final)) {
      return access;
    }
    if (open && !access->eligible && !access->request_fit) return NULL;
    if (access == last) return NULL;
  }
  return NULL;
}

/* A class for the coverage of an access served without a snoop */
static int io_found(const line_entry_t *entry) {
  if (!entry->home.sharers) return FOUND_INVALID;
  if (!home_pointer_mode) return FOUND_PRESENCE;
  return entry->mode == MODE_COUNT ? FOUND_COUNT : FOUND_POINTERS;
}

/* Between transactions: a read with no owner or a write to an empty line could go now without a snoop */
static void io_boundary(line_entry_t *entry) {
  for (io_access_t *access = entry->io_queue; access; access = access->next) {
    int quiet = entry->home.owner < 0 && (access->op == OP_IO_READ || !entry->home.sharers);
    if (access->placed != IO_OPEN || !quiet) continue;
    access->eligible = 1;
    access->eligible_last = now;
    access->found = io_found(entry);
  }
}

static void io_served_quietly(line_entry_t *entry, io_access_t *access) {
  char detail[160];
  char dir[MAX_AGENTS * 4 + 64];
  if (access->eligible) {
    access->placed = IO_QUIET;
    io_quiet++;
    cover_push(access->op == OP_IO_WRITE_FULL ? OP_IO_WRITE : access->op, access->found, OUT_MEMORY);
    return;
  }
  access->placed = IO_UNSURE;
  if (access->request_fit) {
    io_unsure++;
    return;
  }
  dir_text(entry->home, dir, sizeof(dir));
  snprintf(detail, sizeof(detail), "accepted at cycle %lld, no snoop of it matched, directory now %s",
           (long long)access->start, dir);
  home_error(entry, access->op == OP_IO_READ ? "I/O read answered without the snoops its directory calls for" :
                    "I/O write answered without the snoops its directory calls for", detail);
}

/* The match is sure only if no other transaction could have been the access's
   or that of an open access ahead of it */
static void io_place(line_entry_t *entry, home_txn_t *txn, io_access_t *access, int sure) {
  if (access->request_fit) sure = 0;
  for (io_access_t *ahead = entry->io_queue; ahead && ahead != access; ahead = ahead->next) {
    if (ahead->placed != IO_OPEN) continue;
    if (!ahead->eligible) sure = 0;
    io_served_quietly(entry, ahead);
  }
  if (access->placed == IO_QUIET) io_quiet--;
  if (access->placed == IO_UNSURE && access->request_fit) io_unsure--;
  access->placed = IO_SNOOPED;
  access->sure = sure;
  access->txn_first = txn->first_cycle;
  access->txn_hid = txn->hid;
  io_snooped++;
  txn->identified = 1;
  txn->agent = -1;
  txn->op = access->op;
  txn->io_id = access->id;
  txn_check(entry, txn, 0, "snoop the directory does not call for");
  txn_update(entry);
}

/* Only the bridge asks an owner for a copy */
static void io_copy(line_entry_t *entry, home_txn_t *txn) {
  io_access_t *access = io_candidate(entry, txn, 0, 1, NULL);
  char detail[96];
  if (access) {
    io_place(entry, txn, access, 1);
    return;
  }
  snprintf(detail, sizeof(detail), "hid %d", txn->hid);
  home_error(entry, "copy snoop with no I/O read open on the line that it fits", detail);
  txn->failed = 1;
}

/* A request transaction cannot end without its completion, so one that ends
   without it was the bridge's */
static void io_claim(line_entry_t *entry, home_txn_t *txn) {
  io_access_t *access = io_candidate(entry, txn, 1, 0, NULL);
  if (access) io_place(entry, txn, access, 1);
}

/* A completion arrives while the line's transaction has no request. Either the
   snoops were the requester's, or they were the bridge's and the request
   followed without a snoop. A request whose plan is complete is preferred, and
   the access remembers that it may have been served there. A count-mode plan
   may still be going out when the completion leaves, so a partial one only
   counts when the bridge's reading fails. */
static void io_before_completion(line_entry_t *entry, home_txn_t *txn, int agent, int tag, int op,
                                 unsigned completion) {
  io_access_t *access;
  if (!entry->io_queue || txn->answered != txn->snooped) return;
  access = io_candidate(entry, txn, 1, 0, NULL);
  if (!access) return;
  if (request_fits(txn, agent, tag, op, completion, 1)) {
    access->request_fit = 1;
    return;
  }
  io_place(entry, txn, access, 1);
}

/* A write matched for certain lands when its transaction ends, so that every
   later copy of the line must carry it */
static void io_txn_ended(line_entry_t *entry, const home_txn_t *txn) {
  io_access_t *access = io_find(entry, txn->io_id);
  io_stash_first(entry, txn);
  if (access && access->sure && access->op != OP_IO_READ && access->data_handle) {
    sph_model_io_write_done((long long)entry->line, access->data_handle);
  }
}

int sph_home_io_begin(long long line, int write, long long mask) {
  line_entry_t *entry = lookup((uint64_t)line);
  io_access_t *access = (io_access_t *)calloc(1, sizeof(io_access_t));
  io_access_t **tail = &entry->io_queue;
  if (!access) exit(2);
  io_prune(entry);
  access->id = ++io_ids;
  access->op = !write ? OP_IO_READ : (uint64_t)mask == ~0ULL ? OP_IO_WRITE_FULL : OP_IO_WRITE;
  access->start = now;
  access->end = -1;
  access->txn_hid = -1;
  access->stash_target = -1;
  while (*tail) tail = &(*tail)->next;
  *tail = access;
  if (!entry->txn || entry->txn->endable) io_boundary(entry);
  return access->id;
}

void sph_home_io_data(long long line, int id, int handle) {
  line_entry_t *entry = lookup((uint64_t)line);
  io_access_t *access = io_find(entry, id);
  io_write_t *write = pending_find(entry, handle);
  if (!access) return;
  access->data_handle = handle;
  if (write) write->accepted = access->start;
}

/* Acceptance cycle of an access, -1 once it is forgotten */
static int64_t io_accepted_at(const line_entry_t *entry, int id) {
  io_access_t *access = io_find(entry, id);
  return access ? access->start : -1;
}

/* Oldest first can give a copy snoop to a read that was served from memory
   before the owner appeared, while its response is still held. A later read
   whose response shows up with no snoop of its own proves this. Each snooped
   read from there back takes the transaction of the read ahead of it, until a
   read that can have gone without a snoop, which then counts as served from
   memory. That read must have found the line with no owner after the
   transaction of the snooped access ahead of it, because the bridge serves a
   line's accesses in acceptance order. Only an unbroken run of snooped reads is
   moved, and each read must have been accepted before the transaction it takes
   started. */
static int io_shift(line_entry_t *entry, io_access_t *access) {
  io_access_t **ahead;
  io_access_t *taker = access;
  io_access_t *quiet = NULL;
  int count = 0;
  int index;
  if (access->op != OP_IO_READ) return 0;
  for (io_access_t *other = entry->io_queue; other && other != access; other = other->next) count++;
  if (!count) return 0;
  ahead = (io_access_t **)calloc((size_t)count, sizeof(io_access_t *));
  if (!ahead) exit(2);
  index = 0;
  for (io_access_t *other = entry->io_queue; other != access; other = other->next) ahead[index++] = other;

  /* Find the read that was served without a snoop */
  for (index = count - 1; index >= 0 && !quiet; index--) {
    io_access_t *snooped = ahead[index];
    int64_t before = -1;
    if (snooped->placed != IO_SNOOPED || snooped->op != OP_IO_READ || taker->start > snooped->txn_first) break;
    for (int earlier = index - 1; earlier >= 0 && before < 0; earlier--) {
      if (ahead[earlier]->placed == IO_SNOOPED) before = ahead[earlier]->txn_first;
    }
    if (snooped->eligible && snooped->eligible_last > before) quiet = snooped;
    taker = snooped;
  }

  /* Move every match one read later */
  if (quiet) {
    home_txn_t *txn = entry->txn;
    taker = access;
    for (index = count - 1; taker != quiet; index--) {
      io_access_t *snooped = ahead[index];
      taker->placed = IO_SNOOPED;
      taker->sure = 0;
      taker->txn_first = snooped->txn_first;
      if (txn && txn->kind == TXN_REQUEST && txn->identified && txn->agent < 0 && txn->io_id == snooped->id) {
        txn->io_id = taker->id;
      }
      taker = snooped;
    }
    quiet->placed = IO_QUIET;
    quiet->sure = 0;
    io_quiet++;
    io_moved++;
    cover_push(OP_IO_READ, quiet->found, OUT_MEMORY);
  }
  free(ahead);
  return quiet != NULL;
}

/* The first beat of the access's response is out, so its transaction is over,
   and so are those of the open accesses ahead of it. The line's transaction can
   be one of theirs, but nothing yet shows that it is not an agent's request
   when the access could also have gone without a snoop. */
void sph_home_io_end(long long line, int id) {
  line_entry_t *entry = lookup((uint64_t)line);
  io_access_t *access = io_find(entry, id);
  home_txn_t *txn = entry->txn;
  if (!access || access->end >= 0) return;
  access->end = now;
  if (access->placed != IO_OPEN) return;
  if (txn && txn->kind == TXN_REQUEST && !txn->identified && !txn->failed) {
    io_access_t *match = io_candidate(entry, txn, 0, 0, access);

    /* An access that needed a snoop and got none here was served after the
       line's transaction ended, and one that ends with no completion is the
       bridge's */
    if (match && (!match->eligible || (!access->eligible && !access->request_fit))) {
      io_place(entry, txn, match, !match->eligible);
    }
  }
  if (access->placed == IO_OPEN && !access->eligible && !access->request_fit) io_shift(entry, access);
  for (io_access_t *ahead = entry->io_queue; ahead && access->placed == IO_OPEN; ahead = ahead->next) {
    if (ahead->placed == IO_OPEN) io_served_quietly(entry, ahead);
  }
}

static void io_report(void) {
  static const char *found_names[8] = {"invalid", "owner_m", "owner_o", "owner_e",
                                       "pointers", "count", "presence", "shared_all"};
  static const char *outcome_names[6] = {"memory", "recalled", "forward", "upgrade", "victim", "parked"};
  if (io_snooped || io_quiet || io_unsure) {
    printf("sph_model: home I/O accesses: %ld matched to their snoops, %ld served without a snoop, "
           "%ld possibly served in a request's transaction, %ld copy snoops moved to a later read\n",
           io_snooped, io_quiet, io_unsure, io_moved);
  }
  for (int kind = 0; kind < 2; kind++) {
    printf("sph_model: I/O %s by directory found:", kind ? "writes" : "reads");
    for (int f = 0; f < 8; f++) printf(" %s %ld", found_names[f], io_found_count[kind][f]);
    printf(", by outcome:");
    for (int o = 0; o < 6; o++) printf(" %s %ld", outcome_names[o], io_outcome_count[kind][o]);
    printf("\n");
  }
}


/* ------------------------------------------------------------------------ */
/* Stashed I/O writes. The I/O master names the target of every write whose
   stash the bridge takes (hint, enable at AW, a supported access and a target
   of the build). The stash snoop joins the write's transaction, or starts it
   when the first phase snoops nobody, and the target answers it once. After
   an accept the fill must carry the written line and the directory ends with
   the target as owner in E; after a decline or a drop it ends empty. */

#define STASH_COVER_QUEUE 64

static uint8_t stash_open[MAX_AGENTS][MAX_HIDS];
static uint64_t stash_line[MAX_AGENTS][MAX_HIDS];
static long stash_snoops;
static long stash_accepted;
static long stash_declined;
static long stash_dropped;
static long stash_fills;
static long stash_checks;
static long stash_outcomes[3];
static int stash_queue[STASH_COVER_QUEUE][2];
static int stash_head;
static int stash_count;

static void stash_reset(void) {
  memset(stash_open, 0, sizeof(stash_open));
  stash_accepted = 0;
  stash_declined = 0;
  stash_dropped = 0;
  stash_head = 0;
  stash_count = 0;
}

/* First phase: 0 none, 1 pointer or presence snoops, 2 count-mode kill-all, 3 recover */
static int stash_first_phase(const home_txn_t *txn) {
  int kind = 0;
  if (txn->recover) return 3;
  for (int a = 0; a < agents; a++) {
    if (txn->snoop_op[a] == SNP_KILL_ALL) return 2;
    if (txn->snoop_op[a] >= 0) kind = 1;
  }
  return kind;
}

static void stash_push(int outcome, int first) {
  int tail;
  stash_outcomes[outcome]++;
  if (stash_count == STASH_COVER_QUEUE) return;
  tail = (stash_head + stash_count) % STASH_COVER_QUEUE;
  stash_queue[tail][0] = outcome;
  stash_queue[tail][1] = first;
  stash_count++;
}

int sph_home_stash_sample(int *outcome, int *first_phase) {
  if (!stash_count) return 0;
  *outcome = stash_queue[stash_head][0];
  *first_phase = stash_queue[stash_head][1];
  stash_head = (stash_head + 1) % STASH_COVER_QUEUE;
  stash_count--;
  return 1;
}

void sph_model_stash_counts(int *accepted, int *declined, int *dropped) {
  *accepted = (int)stash_accepted;
  *declined = (int)stash_declined;
  *dropped = (int)stash_dropped;
}

void sph_model_stash_clear(void) {
  stash_accepted = 0;
  stash_declined = 0;
  stash_dropped = 0;
}

static void io_stash_first(line_entry_t *entry, const home_txn_t *txn) {
  io_access_t *access = io_find(entry, txn->io_id);
  if (access && access->stash_state == STASH_OPEN) access->stash_first = stash_first_phase(txn);
}

/* A lookup that hit the line's entry always keeps its way, so only a miss
   may drop the stash */
static void stash_drop(line_entry_t *entry, io_access_t *access) {
  char detail[96];
  access->stash_state = STASH_DROPPED;
  stash_dropped++;
  stash_push(2, access->stash_first);
  if (access->sure && (access->stash_first == 1 || access->stash_first == 2)) {
    snprintf(detail, sizeof(detail), "write accepted at cycle %lld with a stash for agent %d",
             (long long)access->start, access->stash_target);
    home_error(entry, "stash dropped although the lookup found the line's entry", detail);
  }
}

/* A stashed write whose response is out was dropped once the line has moved
   on without its stash snoop: a completion (hid -1), a slot, another
   tracker's snoop after the write's own transaction, or a quiet point (-2).
   A snoop may still be the write's own first phase when the write was never
   matched, so that case waits for a later sign. */
static void stash_settle(line_entry_t *entry, int hid) {
  for (io_access_t *access = entry->io_queue; access; access = access->next) {
    int moved_on;
    if (access->stash_state != STASH_OPEN || access->end < 0 || (hid != -2 && access->end >= now)) continue;
    moved_on = hid < 0 || (hid >= home_slot_base && hid < home_done_base) ||
               (access->placed == IO_SNOOPED && access->txn_hid != hid);
    if (moved_on) stash_drop(entry, access);
  }
}

void sph_home_io_stash(long long line, int id, int target) {
  io_access_t *access = io_find(lookup((uint64_t)line), id);
  if (!access || target < 0 || target >= agents) return;
  access->stash_target = target;
  access->stash_state = STASH_OPEN;
}

/* A memory write with partial strobes that the I/O master gave to access id.
   Returns 1 when that write's stash went ahead, which needs every strobe. */
int sph_home_io_partial(long long line, int id) {
  io_access_t *access = io_find(lookup((uint64_t)line), id);
  if (!access) return 0;
  access->partial_written = 1;
  return access->stash_state >= STASH_SNOOPED && access->stash_state <= STASH_DECLINED;
}

/* Returns the I/O access the stash snoop belongs to, 0 for none */
int sph_home_stash_snoop(int dst, int hid, long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  home_txn_t *txn = entry->txn;
  io_access_t *access = NULL;
  int reuse;
  char detail[160];
  if (dst < 0 || dst >= agents || hid < 0 || hid >= MAX_HIDS) return 0;
  stash_snoops++;
  snprintf(detail, sizeof(detail), "hid %d to agent %d", hid, dst);
  if (stash_open[dst][hid]) home_error(entry, "second stash snoop before the first one's answer", detail);
  stash_open[dst][hid] = 1;
  stash_line[dst][hid] = (uint64_t)line;
  if (hid >= home_trackers) {
    home_error(entry, "stash snoop from a home id that is no tracker", detail);
    return 0;
  }

  /* The target owes the write no answer and holds no copy by the directory */
  if (snoop_open[dst][hid]) home_error(entry, "stash snoop before the target's answer to its first-phase snoop", detail);
  if (entry->home.owner == dst || (entry->home.sharers & BIT(dst))) {
    home_error(entry, "stash snoop to an agent that the directory lists", detail);
  }

  /* The write's own transaction, reopened if its first phase has ended. A
     transaction of the same tracker that served another access has ended. */
  reuse = txn && txn->kind == TXN_REQUEST && txn->hid == hid && txn->stash_state == STASH_NONE &&
          !(txn->identified && txn->agent >= 0);
  if (reuse && txn->identified) {
    access = io_find(entry, txn->io_id);
    if (!access || access->stash_target != dst || access->stash_state != STASH_OPEN) {
      access = NULL;
      reuse = 0;
    }
  }
  if (!reuse) txn = txn_start(entry, TXN_REQUEST, hid);
  if (!txn->identified) {
    io_stash_filter = dst;
    access = io_candidate(entry, txn, 0, 0, NULL);
    io_stash_filter = -1;
    if (access) io_place(entry, txn, access, 1);
  }
  if (!access) {
    home_error(entry, "stash snoop with no write open on the line that stashes to its target", detail);
    txn->failed = 1;
    return 0;
  }

  /* Earlier stashed writes of the line were served first, without a stash */
  for (io_access_t *earlier = entry->io_queue; earlier && earlier != access; earlier = earlier->next) {
    if (earlier->stash_state == STASH_OPEN) stash_drop(entry, earlier);
  }
  if (access->partial_written) {
    snprintf(detail, sizeof(detail), "stash to agent %d of a write accepted at cycle %lld", dst,
             (long long)access->start);
    home_error(entry, "stashed partial write reached memory with partial strobes", detail);
  }
  access->stash_state = STASH_SNOOPED;
  txn->stash_state = STASH_SNOOPED;
  txn->stash_target = dst;
  txn->stash_io_id = access->id;
  txn->endable = 0;
  return access->id;
}

void sph_home_stash_answer(int agent, int hid, int accepted, int state) {
  line_entry_t *entry;
  home_txn_t *txn;
  io_access_t *access;
  char detail[96];
  if (agent < 0 || agent >= agents || hid < 0 || hid >= MAX_HIDS || !stash_open[agent][hid]) return;
  stash_open[agent][hid] = 0;
  entry = lookup(stash_line[agent][hid]);
  txn = entry->txn;
  snprintf(detail, sizeof(detail), "agent %d hid %d, state %c", agent, hid, state_char(state));
  if (accepted) stash_accepted++;
  else stash_declined++;
  if (state != STATE_I) home_error(entry, "stash answer with a state other than I", detail);
  if (!txn || txn->stash_state != STASH_SNOOPED || txn->stash_target != agent || txn->hid != hid) {
    home_error(entry, "stash answer for a transaction that is no longer open", detail);
    return;
  }
  access = io_find(entry, txn->stash_io_id);
  if (accepted) {
    txn->stash_state = STASH_ACCEPTED;
    if (access) access->stash_state = STASH_ACCEPTED;
  } else {
    txn->stash_state = STASH_DECLINED;
    if (access) access->stash_state = STASH_DECLINED;
    stash_push(1, stash_first_phase(txn));
  }
  txn_update(entry);
}

/* The stash fill at the slice's port, beat 0 */
void sph_home_stash_fill(int agent, int hid, long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  home_txn_t *txn = entry->txn;
  io_access_t *access;
  char detail[MAX_AGENTS * 4 + 64];
  if (agent < 0 || agent >= agents) return;
  if (!txn || txn->stash_state != STASH_ACCEPTED || txn->stash_target != agent) {
    snprintf(detail, sizeof(detail), "agent %d hid %d", agent, hid);
    home_error(entry, "stash fill without an accepted stash", detail);
    return;
  }
  if (txn->answered != txn->snooped) {
    snprintf(detail, sizeof(detail), "to agent %d, answers owed by 0x%llx", agent,
             (unsigned long long)(txn->snooped & ~txn->answered));
    home_error(entry, "stash fill before every first-phase answer is in", detail);
  }
  if (entry->home.owner >= 0 || entry->home.sharers) {
    dir_text(entry->home, detail, sizeof(detail));
    home_error(entry, "stash fill while the directory lists holders", detail);
  }
  access = io_find(entry, txn->stash_io_id);
  txn->stash_state = STASH_FILLED;
  if (access) access->stash_state = STASH_FILLED;
  entry->home.owner = agent;
  entry->home.sharers = 0;
  txn->granted_exclusive = 1;
  stash_fills++;
  txn_update(entry);
}

/* The target's done-ack for the stash fill */
void sph_home_stash_done(int agent, long long line) {
  line_entry_t *entry = lookup((uint64_t)line);
  home_txn_t *txn = entry->txn;
  io_access_t *access;
  char detail[48];
  if (agent < 0 || agent >= agents) return;
  if (!txn || txn->stash_state != STASH_FILLED || txn->stash_target != agent) {
    snprintf(detail, sizeof(detail), "agent %d", agent);
    home_error(entry, "done-ack of a stash fill that the transaction did not send", detail);
    return;
  }
  access = io_find(entry, txn->stash_io_id);
  txn->stash_state = STASH_DONE;
  if (access) access->stash_state = STASH_DONE;
  stash_push(0, stash_first_phase(txn));
  txn_update(entry);
}

/* Content of the line once every I/O write accepted no later than the
   stashed one has landed, in acceptance order */
static void stash_content(line_entry_t *entry, const io_access_t *stash, uint64_t word[]) {
  int64_t last = -1;
  content_of(entry, entry->version, word);
  for (;;) {
    io_write_t *next = NULL;
    for (io_write_t *write = entry->pending; write; write = write->next) {
      if (write->atomic || write->accepted < 0 || write->accepted > stash->start || write->accepted <= last) continue;
      if (!next || write->accepted < next->accepted) next = write;
    }
    if (!next) break;
    merge_write(word, next);
    last = next->accepted;
  }
}

/* The stash fill at its target. The fill must carry the written line, merged
   over the line as it stood, so the stashed write lands here. The stash
   snoop was given to the oldest open write stashing to this target, and a
   later one of those may be the one that was served, when the older one was
   dropped with its response held back. Returns the version filled. */
long long sph_model_stash_fill(int agent, long long line, const uint32_t *data) {
  line_entry_t *entry = lookup((uint64_t)line);
  io_access_t *given = NULL;
  uint64_t seen[LINE_WORDS];
  uint64_t content[LINE_WORDS];
  char expected[64];
  char seen_text[64];
  int64_t version;

  stash_checks++;
  words_of(data, seen);
  for (io_access_t *access = entry->io_queue; access && !given; access = access->next) {
    if (access->stash_target == agent && access->stash_state == STASH_FILLED) given = access;
  }
  if (!given) {
    violation(agent, (uint64_t)line, "stash fill", "a fill after the agent's accept", "no accepted stash");
    return identify(entry, seen);
  }
  for (io_access_t *access = given; access; access = access->next) {
    io_write_t *write;
    if (access != given && !(access->stash_target == agent && access->stash_state == STASH_OPEN)) continue;
    if (!access->data_handle) continue;
    stash_content(entry, access, content);
    if (memcmp(content, seen, sizeof(content))) continue;
    write = pending_find(entry, access->data_handle);
    if (write) io_write_land(entry, write);
    if (access != given) {
      home_txn_t *txn = entry->txn;
      access->stash_state = STASH_FILLED;
      access->placed = IO_SNOOPED;
      access->sure = 0;
      given->stash_state = STASH_OPEN;
      stash_drop(entry, given);
      if (txn && txn->stash_io_id == given->id) {
        txn->stash_io_id = access->id;
        txn->io_id = access->id;
      }
    }
    content_of(entry, entry->version, content);
    if (memcmp(content, seen, sizeof(content))) {
      violation(agent, (uint64_t)line, "stash fill data", "the current line", "a line that landed other writes");
    }
    return entry->version;
  }
  version = identify(entry, seen);
  stash_content(entry, given, content);
  snprintf(expected, sizeof(expected), "the written line merged over version %lld", (long long)entry->version);
  if (version < 0) snprintf(seen_text, sizeof(seen_text), "unknown data");
  else snprintf(seen_text, sizeof(seen_text), "version %lld", (long long)version);
  violation(agent, (uint64_t)line, "stash fill data", expected, seen_text);
  return version;
}

static void stash_report(void) {
  if (!stash_snoops && !stash_outcomes[2]) return;
  printf("sph_model: stash %ld snoops, %ld fills, %ld fill data checks; stashes ended %ld accepted, %ld declined, "
         "%ld dropped\n",
         stash_snoops, stash_fills, stash_checks, stash_outcomes[0], stash_outcomes[1], stash_outcomes[2]);
}


#ifdef __cplusplus
}
#endif
