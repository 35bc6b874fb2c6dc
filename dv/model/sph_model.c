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

typedef struct {
  uint64_t line;
  int used;
  int64_t version;
  int64_t mem_version;
  int64_t last_issued;
  uint8_t state[MAX_AGENTS];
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
void sph_model_init(int num_agents) {
  agents = (num_agents > 0 && num_agents <= MAX_AGENTS) ? num_agents : MAX_AGENTS;
  if (!table) table_grow();
  for (size_t i = 0; i < table_size; i++) {
    if (table[i].used) {
      memset(table[i].state, 0, sizeof(table[i].state));
      table[i].version = table[i].mem_version;
    }
  }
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

void sph_model_report(void) {
  printf("sph_model: %zu lines, %ld state changes, %ld stores, %ld data checks, %ld memory writes, "
         "%ld errors\n",
         table_used, state_changes, stores, checks, mem_writes, errors);
  fflush(stdout);
}

#ifdef __cplusplus
}
#endif
