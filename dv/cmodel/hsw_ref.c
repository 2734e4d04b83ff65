/* Hacksaw-FTL transaction-level reference model */
#include "hsw_ref.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ------------------------------------------------------------------------- */
/* Hash map from a 64-bit key to a 64-bit value, linear probing */

typedef struct {
  uint64_t *keys;
  uint64_t *vals;
  uint8_t *used;
  size_t cap;
  size_t count;
} hmap_t;

static uint64_t hmix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

static void hmap_clear(hmap_t *m) {
  free(m->keys);
  free(m->vals);
  free(m->used);
  memset(m, 0, sizeof(*m));
}

static void hmap_put(hmap_t *m, uint64_t key, uint64_t val);

static void hmap_grow(hmap_t *m) {
  hmap_t old = *m;
  size_t cap = old.cap ? old.cap * 2 : 1024;
  m->keys = (uint64_t *)calloc(cap, sizeof(uint64_t));
  m->vals = (uint64_t *)calloc(cap, sizeof(uint64_t));
  m->used = (uint8_t *)calloc(cap, 1);
  m->cap = cap;
  m->count = 0;
  for (size_t i = 0; i < old.cap; i++) {
    if (old.used[i]) hmap_put(m, old.keys[i], old.vals[i]);
  }
  free(old.keys);
  free(old.vals);
  free(old.used);
}

static size_t hmap_slot(const hmap_t *m, uint64_t key) {
  size_t i = hmix(key) & (m->cap - 1);
  while (m->used[i] && m->keys[i] != key) i = (i + 1) & (m->cap - 1);
  return i;
}

static void hmap_put(hmap_t *m, uint64_t key, uint64_t val) {
  if (2 * (m->count + 1) > m->cap) hmap_grow(m);
  size_t i = hmap_slot(m, key);
  if (!m->used[i]) {
    m->used[i] = 1;
    m->keys[i] = key;
    m->count++;
  }
  m->vals[i] = val;
}

static int hmap_get(const hmap_t *m, uint64_t key, uint64_t *val) {
  if (!m->cap) return 0;
  size_t i = hmap_slot(m, key);
  if (!m->used[i]) return 0;
  if (val) *val = m->vals[i];
  return 1;
}

/* Backward-shift delete keeps probe chains intact without tombstones */
static void hmap_del(hmap_t *m, uint64_t key) {
  if (!m->cap) return;
  size_t i = hmap_slot(m, key);
  if (!m->used[i]) return;
  m->used[i] = 0;
  m->count--;
  size_t j = i;
  for (;;) {
    j = (j + 1) & (m->cap - 1);
    if (!m->used[j]) break;
    size_t home = hmix(m->keys[j]) & (m->cap - 1);
    int move = (i <= j) ? (home <= i || home > j) : (home <= i && home > j);
    if (move) {
      m->keys[i] = m->keys[j];
      m->vals[i] = m->vals[j];
      m->used[i] = 1;
      m->used[j] = 0;
      i = j;
    }
  }
}

/* ------------------------------------------------------------------------- */
/* Map model */

typedef struct {
  uint64_t tag;
  uint64_t order;
  uint8_t mapped;
} value_t;

typedef struct {
  uint32_t id;
  uint8_t live;
  uint8_t op;
  uint8_t fua;
  uint32_t lba;
  uint32_t count;
  uint64_t tag;
  uint64_t order;
  value_t expect;
  uint64_t *snapshot;
  size_t snapshot_count;
  uint64_t event;
  uint64_t host_fails;
  uint8_t cut_check;
} cmd_t;

#define CMD_RING 65536u

static uint32_t g_lba_count;
static value_t *g_sent;
static value_t *g_acked;
static uint32_t *g_pending;
static uint8_t *g_uncorrectable;
/* order of the newest write of each LBA that has reached the flash */
static uint64_t *g_programmed_order;
static uint64_t g_order;
static cmd_t g_cmd[CMD_RING];
static char g_msg[512];

#define MAX_TRIMS 256
static uint32_t g_trim_id[MAX_TRIMS];
static uint32_t g_trims;

/* Port events (sends and completions) in order; a flush guarantees what was acknowledged before its arrival */
static uint64_t g_events;

/* tag -> live programmed copies, plus bit 32 once ever programmed */
static hmap_t g_copies;
/* acknowledged writes whose unit is not yet programmed: tag -> lba */
static hmap_t g_unprogrammed;
/* readback ppa -> lba + 1 */
static hmap_t g_readback;
/* write tag -> order at its send */
static hmap_t g_write_order;
/* FUA writes completed on a newer write or trim while their own unit was not programmed: tag -> lba */
static hmap_t g_fua_superseded;
/* failed programs of host-stream die-pages */
static uint64_t g_host_fails;

/* Trims in range whose journal record is not programmed yet, in arrival order, and per LBA the order of the newest
   trim over it whose record is */
typedef struct {
  uint32_t lba;
  uint32_t count;
  uint64_t order;
} trim_rec_t;
static trim_rec_t *g_unjournaled;
static size_t g_unjournaled_n, g_unjournaled_cap;
static uint64_t *g_journaled_order;

static void hist_reset_all(void);
static void hist_sent(const cmd_t *c);
static void hist_done(const cmd_t *c, int ok);
static int cut_read_status(cmd_t *c, int status);
static int cut_read_data(cmd_t *c, uint64_t tag);

static int fail(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(g_msg, sizeof(g_msg), fmt, ap);
  va_end(ap);
  return 1;
}

const char *ref_message(void) { return g_msg; }

void ref_reset(uint32_t lba_count) {
  free(g_sent);
  free(g_acked);
  free(g_pending);
  free(g_uncorrectable);
  free(g_programmed_order);
  free(g_journaled_order);
  for (uint32_t i = 0; i < CMD_RING; i++) {
    free(g_cmd[i].snapshot);
  }
  memset(g_cmd, 0, sizeof(g_cmd));
  g_lba_count = lba_count;
  g_sent = (value_t *)calloc(lba_count ? lba_count : 1, sizeof(value_t));
  g_acked = (value_t *)calloc(lba_count ? lba_count : 1, sizeof(value_t));
  g_pending = (uint32_t *)calloc(lba_count ? lba_count : 1, sizeof(uint32_t));
  g_uncorrectable = (uint8_t *)calloc(lba_count ? lba_count : 1, 1);
  g_programmed_order = (uint64_t *)calloc(lba_count ? lba_count : 1, sizeof(uint64_t));
  g_journaled_order = (uint64_t *)calloc(lba_count ? lba_count : 1, sizeof(uint64_t));
  g_unjournaled_n = 0;
  g_order = 0;
  g_trims = 0;
  g_host_fails = 0;
  hmap_clear(&g_copies);
  hmap_clear(&g_unprogrammed);
  hmap_clear(&g_readback);
  hmap_clear(&g_write_order);
  hmap_clear(&g_fua_superseded);
  hist_reset_all();
  g_msg[0] = 0;
}

uint32_t ref_lba_count(void) { return g_lba_count; }

static cmd_t *cmd_of(uint32_t id) {
  cmd_t *c = &g_cmd[id % CMD_RING];
  if (!c->live || c->id != id) return NULL;
  return c;
}

static int trim_in_range(uint32_t lba, uint32_t count) {
  return count != 0 && lba < g_lba_count && (uint64_t)lba + count <= g_lba_count;
}

/* Pending trims cover their LBAs for the erase check */
static int trim_pending_over(uint32_t lba) {
  for (uint32_t i = 0; i < g_trims; i++) {
    const cmd_t *c = cmd_of(g_trim_id[i]);
    if (c && lba >= c->lba && (uint64_t)lba < (uint64_t)c->lba + c->count) return 1;
  }
  return 0;
}

static void trim_forget(uint32_t id) {
  for (uint32_t i = 0; i < g_trims; i++) {
    if (g_trim_id[i] == id) {
      g_trim_id[i] = g_trim_id[--g_trims];
      return;
    }
  }
}

void ref_cmd_send(uint32_t id, int op, int fua, uint32_t lba, uint32_t count, uint64_t tag) {
  cmd_t *c = &g_cmd[id % CMD_RING];
  free(c->snapshot);
  memset(c, 0, sizeof(*c));
  c->id = id;
  c->live = 1;
  c->op = (uint8_t)op;
  c->fua = (uint8_t)fua;
  c->lba = lba;
  c->count = count;
  c->tag = tag;
  c->order = ++g_order;
  c->event = ++g_events;
  c->host_fails = g_host_fails;
  hist_sent(c);

  switch (op) {
    case REF_OP_READ:
      if (lba < g_lba_count) c->expect = g_sent[lba];
      break;
    case REF_OP_WRITE:
      if (lba < g_lba_count) {
        g_sent[lba].tag = tag;
        g_sent[lba].mapped = 1;
        g_sent[lba].order = c->order;
        g_pending[lba]++;
        hmap_put(&g_write_order, tag, c->order);
      }
      break;
    case REF_OP_TRIM:
      if (g_trims < MAX_TRIMS) g_trim_id[g_trims++] = id;
      if (trim_in_range(lba, count)) {
        if (g_unjournaled_n == g_unjournaled_cap) {
          g_unjournaled_cap = g_unjournaled_cap ? 2 * g_unjournaled_cap : 256;
          g_unjournaled = (trim_rec_t *)realloc(g_unjournaled, g_unjournaled_cap * sizeof(trim_rec_t));
        }
        g_unjournaled[g_unjournaled_n].lba = lba;
        g_unjournaled[g_unjournaled_n].count = count;
        g_unjournaled[g_unjournaled_n].order = c->order;
        g_unjournaled_n++;
        for (uint64_t l = lba; l < (uint64_t)lba + count; l++) {
          g_sent[l].mapped = 0;
          g_sent[l].tag = 0;
          g_sent[l].order = c->order;
        }
      }
      break;
    default:
      break;
  }

  if (op == REF_OP_FLUSH) wa_flush();
  if (op == REF_OP_WRITE && fua) wa_fua();

  /* Flush and FUA: every write acknowledged so far must be programmed at completion */
  if (op == REF_OP_FLUSH || (op == REF_OP_WRITE && fua)) {
    c->snapshot_count = g_unprogrammed.count;
    c->snapshot = (uint64_t *)calloc(c->snapshot_count ? c->snapshot_count : 1, sizeof(uint64_t));
    size_t n = 0;
    for (size_t i = 0; i < g_unprogrammed.cap; i++) {
      if (g_unprogrammed.used[i]) c->snapshot[n++] = g_unprogrammed.keys[i];
    }
  }
}

static int tag_ever_programmed(uint64_t tag) {
  uint64_t v;
  return hmap_get(&g_copies, tag, &v) && (v >> 32);
}

int ref_tag_programmed(uint64_t tag) { return tag_ever_programmed(tag); }

/* An acknowledged write also counts as durable once a newer write of its LBA is programmed, or a newer trim over it
   is journaled, because the LBA then reads as a later value. A program failure whose re-placement was discarded for
   that newer write or trim ends this way, and the newer command may still wait for its acknowledgement (a FUA write
   held by the failure, or a trim still walking). */
static int check_durable(const cmd_t *c, const char *what) {
  for (size_t i = 0; i < c->snapshot_count; i++) {
    uint64_t tag = c->snapshot[i];
    uint32_t lba = (uint32_t)(tag >> 32);
    if (tag_ever_programmed(tag)) continue;
    if (lba < g_lba_count && g_acked[lba].mapped && g_acked[lba].tag == tag &&
        g_programmed_order[lba] <= g_acked[lba].order && g_journaled_order[lba] <= g_acked[lba].order)
      return fail("%s tag %u completed while LBA 0x%x (write tag 0x%016llx, acknowledged before it) is not programmed",
                  what, c->id, lba, (unsigned long long)tag);
  }
  return 0;
}

/* A FUA write completes once its unit is programmed. The one exception is a unit whose program failed and whose
   re-placement was discarded for a WRITE or TRIM of the LBA accepted after it. The FUA may then complete once that
   newer write is programmed, or the trim journaled. Its unit must then never be programmed, which
   ref_unit_programmed checks, because a re-placement that landed is programmed after all. */
static int check_fua(const cmd_t *c) {
  if (!tag_ever_programmed(c->tag)) {
    int newer = g_programmed_order[c->lba] > c->order || g_journaled_order[c->lba] > c->order;
    if (!newer)
      return fail("FUA write of LBA 0x%x (tag 0x%016llx) completed before its unit was programmed, and no later "
                  "write or trim of the LBA is programmed", c->lba, (unsigned long long)c->tag);
    if (g_host_fails == c->host_fails)
      return fail("FUA write of LBA 0x%x (tag 0x%016llx) completed before its unit was programmed, and no host-stream "
                  "program failed since it was accepted", c->lba, (unsigned long long)c->tag);
    if (check_durable(c, "FUA write")) return 1;
    hmap_put(&g_fua_superseded, c->tag, c->lba);
    return 0;
  }
  return check_durable(c, "FUA write");
}

int ref_cmd_done(uint32_t id, int status) {
  cmd_t *c = cmd_of(id);
  if (!c) return fail("completion for command %u that is not outstanding", id);
  int err = 0;
  int out_of_range = c->lba >= g_lba_count;
  g_events++;
  if (c->cut_check) return cut_read_status(c, status);
  hist_done(c, status == REF_ST_OK);

  switch (c->op) {
    case REF_OP_READ:
      if (out_of_range && status != REF_ST_INVALID)
        err = fail("read of LBA 0x%x beyond LBA_COUNT completed with status %d, expected INVALID", c->lba, status);
      else if (!out_of_range && status == REF_ST_INVALID)
        err = fail("read of LBA 0x%x completed INVALID", c->lba);
      else if (status == REF_ST_UNCORRECTABLE && !(c->lba < g_lba_count && g_uncorrectable[c->lba]))
        err = fail("read of LBA 0x%x completed UNCORRECTABLE with no failure injected", c->lba);
      else if (status > REF_ST_INVALID)
        err = fail("read of LBA 0x%x completed with unknown status %d", c->lba, status);
      else if (status == REF_ST_UNMAPPED && c->expect.mapped)
        err = fail("read of LBA 0x%x returned UNMAPPED, expected tag 0x%016llx", c->lba,
                   (unsigned long long)c->expect.tag);
      break;

    case REF_OP_WRITE:
      if (out_of_range) {
        if (status != REF_ST_INVALID)
          err = fail("write of LBA 0x%x beyond LBA_COUNT completed with status %d, expected INVALID", c->lba, status);
        break;
      }
      if (status != REF_ST_OK) {
        err = fail("write of LBA 0x%x completed with status %d", c->lba, status);
        break;
      }
      g_pending[c->lba]--;
      if (c->order > g_acked[c->lba].order) {
        g_acked[c->lba].tag = c->tag;
        g_acked[c->lba].mapped = 1;
        g_acked[c->lba].order = c->order;
      }
      if (!tag_ever_programmed(c->tag)) hmap_put(&g_unprogrammed, c->tag, c->lba);
      if (c->fua) err = check_fua(c);
      break;

    case REF_OP_TRIM:
      trim_forget(id);
      if (!trim_in_range(c->lba, c->count)) {
        if (status != REF_ST_INVALID)
          err = fail("trim 0x%x+%u outside the LBA range completed with status %d", c->lba, c->count, status);
        break;
      }
      if (status != REF_ST_OK) {
        err = fail("trim 0x%x+%u completed with status %d", c->lba, c->count, status);
        break;
      }
      for (uint64_t l = c->lba; l < (uint64_t)c->lba + c->count; l++) {
        if (c->order > g_acked[l].order) {
          g_acked[l].mapped = 0;
          g_acked[l].tag = 0;
          g_acked[l].order = c->order;
        }
      }
      break;

    case REF_OP_FLUSH:
      if (status != REF_ST_OK)
        err = fail("flush completed with status %d", status);
      else
        err = check_durable(c, "flush");
      break;
  }

  /* A read answered with data stays open until its data is checked */
  if (err || c->op != REF_OP_READ || (status != REF_ST_BUFFER_HIT && status != REF_ST_OK)) {
    free(c->snapshot);
    c->snapshot = NULL;
    c->live = 0;
  }
  return err;
}

uint64_t ref_read_expect(uint32_t id) {
  cmd_t *c = cmd_of(id);
  return c ? c->expect.tag : 0;
}

int ref_read_expect_mapped(uint32_t id) {
  cmd_t *c = cmd_of(id);
  return c ? c->expect.mapped : 0;
}

/* Reads are ordered after every command on their LBA sent before them, so one value is allowed */
int ref_read_data(uint32_t id, uint64_t tag) {
  cmd_t *c = cmd_of(id);
  if (!c || c->op != REF_OP_READ) return fail("read data for command %u that is not an open read", id);
  c->live = 0;
  if (c->cut_check) return cut_read_data(c, tag);
  if (!c->expect.mapped)
    return fail("read of LBA 0x%x returned tag 0x%016llx, expected UNMAPPED", c->lba, (unsigned long long)tag);
  if (c->expect.tag != tag)
    return fail("read of LBA 0x%x returned tag 0x%016llx, expected 0x%016llx", c->lba, (unsigned long long)tag,
                (unsigned long long)c->expect.tag);
  return 0;
}

/* A buffer goes back once its unit is programmed. The one exception is a unit whose program failed and whose
   re-placement was discarded because a later write or trim of its LBA had reached the map, so the LBA must have been
   sent again since. */
int ref_buf_release(uint64_t tag) {
  uint32_t lba = (uint32_t)(tag >> 32);
  if (tag_ever_programmed(tag)) return 0;
  hmap_del(&g_fua_superseded, tag);
  if (lba < g_lba_count && !(g_sent[lba].mapped && g_sent[lba].tag == tag)) return 0;
  return fail("buffer of write tag 0x%016llx released before its unit was programmed, and LBA 0x%x was not written "
              "or trimmed since", (unsigned long long)tag, lba);
}

/* A trim record reached the flash in a journal unit. Records of trims with the same range come in arrival order,
   so the oldest such trim still waiting is the one. */
void ref_trim_journaled(uint32_t lba, uint32_t count) {
  for (size_t i = 0; i < g_unjournaled_n; i++) {
    const trim_rec_t t = g_unjournaled[i];
    if (t.lba != lba || t.count != count) continue;
    for (uint64_t l = lba; l < (uint64_t)lba + count && l < g_lba_count; l++) {
      if (t.order > g_journaled_order[l]) g_journaled_order[l] = t.order;
    }
    memmove(&g_unjournaled[i], &g_unjournaled[i + 1], (g_unjournaled_n - i - 1) * sizeof(trim_rec_t));
    g_unjournaled_n--;
    return;
  }
}

void ref_uncorrectable(uint32_t lba) {
  if (lba < g_lba_count) g_uncorrectable[lba] = 1;
}

int ref_unit_programmed(uint64_t tag, uint32_t lba, uint32_t ppa) {
  uint64_t v = 0;
  uint64_t order = 0;
  int err = 0;
  if (hmap_get(&g_fua_superseded, tag, NULL)) {
    err = fail("unit of FUA write tag 0x%016llx (LBA 0x%x) programmed at PPA 0x%08x after the FUA completed, which it "
               "could only do if the unit's re-placement had been discarded", (unsigned long long)tag, lba, ppa);
    hmap_del(&g_fua_superseded, tag);
  }
  if (lba < g_lba_count && hmap_get(&g_write_order, tag, &order) && order > g_programmed_order[lba])
    g_programmed_order[lba] = order;
  hmap_get(&g_copies, tag, &v);
  v = ((v & 0xffffffffULL) + 1) | (1ULL << 32);
  hmap_put(&g_copies, tag, v);
  hmap_del(&g_unprogrammed, tag);
  return err;
}

void ref_host_program_failed(void) { g_host_fails++; }

/* An erase may destroy a copy of current data only when another programmed copy exists */
int ref_unit_erased(uint64_t tag, uint32_t lba, uint32_t ppa) {
  uint64_t v = 0;
  int err = 0;
  hmap_get(&g_copies, tag, &v);
  uint32_t live = (uint32_t)(v & 0xffffffffULL);
  if (lba < g_lba_count && live <= 1 && g_acked[lba].mapped && g_acked[lba].tag == tag && g_pending[lba] == 0 &&
      g_sent[lba].order == g_acked[lba].order && !trim_pending_over(lba))
    err = fail("erase of PPA 0x%08x destroys the only copy of LBA 0x%x (tag 0x%016llx), which is mapped", ppa, lba,
               (unsigned long long)tag);
  if (live) hmap_put(&g_copies, tag, (v & ~0xffffffffULL) | (live - 1));
  return err;
}

uint64_t ref_current_tag(uint32_t lba, int *mapped) {
  if (lba >= g_lba_count) {
    *mapped = 0;
    return 0;
  }
  *mapped = g_sent[lba].mapped;
  return g_sent[lba].tag;
}

int ref_current_mapped(uint32_t lba) { return lba < g_lba_count ? g_sent[lba].mapped : 0; }

uint64_t ref_current_value(uint32_t lba) { return lba < g_lba_count ? g_sent[lba].tag : 0; }

uint32_t ref_pending(uint32_t lba) { return lba < g_lba_count ? g_pending[lba] : 0; }

void ref_readback_reset(void) { hmap_clear(&g_readback); }

int ref_readback_ppa(uint32_t lba, uint32_t ppa) {
  uint64_t other;
  if (hmap_get(&g_readback, ppa, &other) && other != (uint64_t)lba + 1)
    return fail("LBAs 0x%x and 0x%x both read from PPA 0x%08x", (uint32_t)(other - 1), lba, ppa);
  hmap_put(&g_readback, ppa, (uint64_t)lba + 1);
  return 0;
}

/* ------------------------------------------------------------------------- */
/* Power loss. Every LBA keeps the versions that a rebuild may still return: from its floor (the newest version
   acknowledged before the arrival of the newest completed flush, or a completed FUA write) to the newest version
   sent. After a cut the first read of each LBA must return one of them, and that version becomes the LBA's new
   base. */

typedef struct {
  uint64_t tag;
  uint64_t order;
  uint64_t done;
  uint8_t mapped;
  uint8_t fua;
  uint8_t base;
} version_t;

typedef struct {
  version_t *v;
  uint32_t n;
  uint32_t cap;
} history_t;

#define REF_TAG_UNCORRECTABLE 0xFFFFFFFFFFFFFFFEULL

static history_t *g_hist;
static uint32_t g_hist_lbas;
static uint64_t g_flush_arrival;
static uint8_t g_cut;
static uint8_t *g_checked;
static uint32_t g_checked_count;
static uint32_t g_cut_choices;
static uint32_t g_cuts;

static void hist_push(uint32_t lba, version_t v) {
  history_t *h = &g_hist[lba];
  if (h->n == h->cap) {
    h->cap = h->cap ? h->cap * 2 : 4;
    h->v = (version_t *)realloc(h->v, sizeof(version_t) * h->cap);
  }
  h->v[h->n++] = v;
}

static void hist_set_base(uint32_t lba, uint8_t mapped, uint64_t tag) {
  version_t v = {tag, 0, 0, mapped, 0, 1};
  g_hist[lba].n = 0;
  hist_push(lba, v);
}

static void hist_reset_all(void) {
  for (uint32_t l = 0; l < g_hist_lbas; l++) free(g_hist[l].v);
  free(g_hist);
  free(g_checked);
  g_hist_lbas = g_lba_count;
  g_hist = (history_t *)calloc(g_hist_lbas ? g_hist_lbas : 1, sizeof(history_t));
  g_checked = (uint8_t *)calloc(g_hist_lbas ? g_hist_lbas : 1, 1);
  for (uint32_t l = 0; l < g_hist_lbas; l++) hist_set_base(l, 0, 0);
  g_events = 0;
  g_flush_arrival = 0;
  g_cut = 0;
  g_checked_count = 0;
  g_cut_choices = 0;
  g_cuts = 0;
}

static uint32_t hist_floor(uint32_t lba) {
  const history_t *h = &g_hist[lba];
  uint32_t f = 0;
  for (uint32_t i = 0; i < h->n; i++) {
    const version_t *v = &h->v[i];
    if (v->base || (v->done && (v->done < g_flush_arrival || v->fua))) f = i;
  }
  return f;
}

static void hist_prune(uint32_t lba) {
  history_t *h = &g_hist[lba];
  uint32_t f = hist_floor(lba);
  if (f == 0) return;
  memmove(h->v, h->v + f, sizeof(version_t) * (h->n - f));
  h->n -= f;
}

static version_t *hist_find(uint32_t lba, uint64_t order) {
  history_t *h = &g_hist[lba];
  for (uint32_t i = h->n; i-- > 0;) {
    if (h->v[i].order == order) return &h->v[i];
  }
  return NULL;
}

static void hist_sent(const cmd_t *c) {
  if (c->op == REF_OP_WRITE && c->lba < g_lba_count) {
    version_t v = {c->tag, c->order, 0, 1, c->fua, 0};
    hist_push(c->lba, v);
  } else if (c->op == REF_OP_TRIM && trim_in_range(c->lba, c->count)) {
    for (uint64_t l = c->lba; l < (uint64_t)c->lba + c->count; l++) {
      version_t v = {0, c->order, 0, 0, 0, 0};
      hist_push((uint32_t)l, v);
    }
  } else if (c->op == REF_OP_READ && g_cut && c->lba < g_lba_count && !g_checked[c->lba]) {
    ((cmd_t *)c)->cut_check = 1;
  }
}

/* A write or trim that did not complete OK never took effect */
static void hist_drop(uint32_t lba, uint64_t order) {
  history_t *h = &g_hist[lba];
  for (uint32_t i = h->n; i-- > 0;) {
    if (h->v[i].order == order && !h->v[i].base) {
      memmove(h->v + i, h->v + i + 1, sizeof(version_t) * (h->n - i - 1));
      h->n--;
      return;
    }
  }
}

static void hist_done(const cmd_t *c, int ok) {
  if (c->op == REF_OP_WRITE && c->lba < g_lba_count) {
    version_t *v = hist_find(c->lba, c->order);
    if (!ok) hist_drop(c->lba, c->order);
    else if (v) v->done = g_events;
  } else if (c->op == REF_OP_TRIM && trim_in_range(c->lba, c->count)) {
    for (uint64_t l = c->lba; l < (uint64_t)c->lba + c->count; l++) {
      version_t *v = hist_find((uint32_t)l, c->order);
      if (!ok) hist_drop((uint32_t)l, c->order);
      else if (v) v->done = g_events;
    }
  } else if (c->op == REF_OP_FLUSH && ok && c->event > g_flush_arrival) {
    g_flush_arrival = c->event;
    for (uint32_t l = 0; l < g_lba_count; l++) hist_prune(l);
  }
}

/* Commands open at the port are lost; returns the number of LBAs with more than one version allowed */
uint32_t ref_power_cut(void) {
  g_cuts++;
  if (g_cut) return g_cut_choices;
  for (uint32_t i = 0; i < CMD_RING; i++) {
    free(g_cmd[i].snapshot);
    g_cmd[i].snapshot = NULL;
    g_cmd[i].live = 0;
  }
  g_trims = 0;
  g_unjournaled_n = 0;
  hmap_clear(&g_unprogrammed);
  g_cut_choices = 0;
  for (uint32_t l = 0; l < g_lba_count; l++) {
    hist_prune(l);
    if (g_hist[l].n > 1) g_cut_choices++;
    g_checked[l] = 0;
    /* until its read-back the LBA has no single current value, so the erase check leaves it alone */
    g_pending[l] = 1;
  }
  g_checked_count = 0;
  g_cut = 1;
  return g_cut_choices;
}

int ref_cut_pending(void) { return g_cut; }

static int cut_allowed(uint32_t lba, uint8_t mapped, uint64_t tag) {
  const history_t *h = &g_hist[lba];
  for (uint32_t i = 0; i < h->n; i++) {
    if (h->v[i].mapped == mapped && (!mapped || h->v[i].tag == tag)) return 1;
  }
  return 0;
}

static const char *cut_versions(uint32_t lba) {
  static char buf[256];
  const history_t *h = &g_hist[lba];
  size_t n = 0;
  buf[0] = 0;
  for (uint32_t i = 0; i < h->n && n + 24 < sizeof(buf); i++) {
    if (h->v[i].mapped)
      n += (size_t)snprintf(buf + n, sizeof(buf) - n, "%s0x%016llx", i ? " " : "", (unsigned long long)h->v[i].tag);
    else
      n += (size_t)snprintf(buf + n, sizeof(buf) - n, "%sUNMAPPED", i ? " " : "");
  }
  return buf;
}

static void cut_adopt(uint32_t lba, uint8_t mapped, uint64_t tag) {
  hist_set_base(lba, mapped, tag);
  g_sent[lba].tag = tag;
  g_sent[lba].mapped = mapped;
  g_sent[lba].order = g_order;
  g_acked[lba] = g_sent[lba];
  g_pending[lba] = 0;
  if (!g_checked[lba]) g_checked_count++;
  g_checked[lba] = 1;
}

static int cut_read_status(cmd_t *c, int status) {
  uint32_t l = c->lba;
  switch (status) {
    case REF_ST_OK:
    case REF_ST_BUFFER_HIT:
      return 0;
    case REF_ST_UNMAPPED:
      c->live = 0;
      if (!cut_allowed(l, 0, 0)) {
        int err = fail("after power loss LBA 0x%x reads UNMAPPED, rebuild may return only: %s", l, cut_versions(l));
        cut_adopt(l, 0, 0);
        return err;
      }
      cut_adopt(l, 0, 0);
      return 0;
    case REF_ST_UNCORRECTABLE:
      c->live = 0;
      if (!g_uncorrectable[l]) {
        int err = fail("after power loss LBA 0x%x reads UNCORRECTABLE with no failure injected, rebuild may return "
                       "only: %s", l, cut_versions(l));
        cut_adopt(l, 1, REF_TAG_UNCORRECTABLE);
        return err;
      }
      cut_adopt(l, 1, REF_TAG_UNCORRECTABLE);
      return 0;
    default:
      c->live = 0;
      return fail("after power loss the read of LBA 0x%x completed with status %d", l, status);
  }
}

static int cut_read_data(cmd_t *c, uint64_t tag) {
  uint32_t l = c->lba;
  if (!cut_allowed(l, 1, tag)) {
    int err = fail("after power loss LBA 0x%x reads tag 0x%016llx, rebuild may return only: %s", l,
                   (unsigned long long)tag, cut_versions(l));
    cut_adopt(l, 1, tag);
    return err;
  }
  cut_adopt(l, 1, tag);
  return 0;
}

/* Number of versions rebuild may return for an LBA; 0 out of range */
uint32_t ref_cut_versions(uint32_t lba) { return lba < g_lba_count ? g_hist[lba].n : 0; }

/* Ends the read-back after a rebuild; returns the number of LBAs not read back */
uint32_t ref_cut_finish(void) {
  uint32_t missing = g_lba_count - g_checked_count;
  if (g_cut) {
    for (uint32_t l = 0; l < g_lba_count; l++) {
      if (!g_checked[l]) g_pending[l] = 0;
    }
  }
  g_cut = 0;
  return missing;
}

/* ------------------------------------------------------------------------- */
/* GC, placement and durability model for write amplification */

enum { SB_FREE = 0, SB_OPEN = 1, SB_CLOSED = 2 };
enum { WA_HOST = 0, WA_GC = 1, WA_COLD = 2, WA_SYS = 3, WA_STREAMS = 4 };

typedef struct {
  uint8_t state;
  uint8_t stream;
  uint32_t capacity;
  uint32_t fill;
  uint32_t valid;
  uint32_t erase_count;
  uint64_t close_order;
  uint64_t close_seq;
  uint64_t bucket_order;
  uint64_t free_order;
  int32_t *lbas;
  uint64_t bad_mask;
} wa_sb_t;

typedef struct {
  int32_t open;
  int32_t next;
} wa_wp_t;

static struct {
  uint32_t channels, dies_per_channel, blocks, pages, lba_count;
  uint32_t start_on, start_off;
  int cold_en;
  int ready;
  wa_sb_t *sb;
  int64_t *loc;
  wa_wp_t wp[WA_STREAMS];
  uint32_t free_count;
  uint32_t free_min;
  int gc_active;
  uint64_t close_count;
  uint64_t seq;
  int32_t victim;
  uint32_t victim_pos;
  double pace;
  double credit;
  int policy;
  uint32_t raw_units, recip, recip_shift, span, gain, meter, reserve, start_floor, urgent_floor;
  uint64_t valid_total;
  uint32_t ratio;
  uint32_t start_on_cur, start_off_cur;
  uint32_t urgent_on_cur, urgent_off_cur;
  int futile;
  uint32_t futile_free;
  uint64_t stat_picks, stat_pick_valid, stat_free_sum, stat_writes;
  /* victim choice */
  int cost_benefit;
  uint32_t sb_units;
  uint32_t bucket_shift;
  uint32_t full_bucket;
  uint64_t bucket_seq;
  int32_t tracked[32];
  uint32_t tracked_valid[32];
  uint64_t free_seq;
  /* durability */
  uint32_t ckpt_interval;
  int ckpt_periodic;
  uint32_t ckpt_host_units;
  uint32_t ckpt_sb;
  uint32_t sys_closed;
  int journal_on;
  uint32_t journal_places;
  uint32_t journal_records;
  uint32_t journal_unprogrammed;
  int fua_next;
  uint64_t count[WA_N_COUNTS];
  uint64_t mark[WA_N_COUNTS];
} wa;

static void wa_checkpoint(int trigger);
static void wa_close(int stream);

static uint32_t umax(uint32_t a, uint32_t b) { return a > b ? a : b; }
static uint32_t umin(uint32_t a, uint32_t b) { return a < b ? a : b; }

static void wa_free_all(void) {
  if (wa.sb) {
    for (uint32_t i = 0; i < wa.blocks; i++) free(wa.sb[i].lbas);
  }
  free(wa.sb);
  free(wa.loc);
  wa.sb = NULL;
  wa.loc = NULL;
}

void wa_init(uint32_t channels, uint32_t dies_per_channel, uint32_t blocks, uint32_t pages, uint32_t lba_count,
             uint32_t start_on, uint32_t start_off, int cold_en) {
  wa_free_all();
  memset(&wa, 0, sizeof(wa));
  wa.channels = channels;
  wa.dies_per_channel = dies_per_channel;
  wa.blocks = blocks;
  wa.pages = pages;
  wa.lba_count = lba_count;
  wa.start_on = start_on;
  wa.start_off = start_off;
  wa.cold_en = cold_en;
  wa.sb = (wa_sb_t *)calloc(blocks, sizeof(wa_sb_t));
  wa.loc = (int64_t *)malloc(sizeof(int64_t) * (lba_count ? lba_count : 1));
  for (uint32_t l = 0; l < lba_count; l++) wa.loc[l] = -1;
  for (int s = 0; s < WA_STREAMS; s++) wa.wp[s].open = wa.wp[s].next = -1;
  wa.victim = -1;
  for (int b = 0; b < 32; b++) wa.tracked[b] = -1;
  /* register reset values: WM_METER.CKPT_SB 1, JOURNAL_UNITS 32 */
  wa.ckpt_sb = 1;
  wa.journal_on = 1;
  wa.journal_places = 32;
}

void wa_set_bad(uint32_t sb, uint32_t die, uint32_t plane) {
  if (sb < wa.blocks) wa.sb[sb].bad_mask |= 1ULL << (die * 4 + plane);
}

static uint32_t good_planes(uint64_t bad_mask, uint32_t die) {
  uint32_t n = 0;
  for (uint32_t p = 0; p < 4; p++)
    if (!((bad_mask >> (die * 4 + p)) & 1)) n++;
  return n;
}

static uint32_t wa_row_units(uint64_t bad) {
  uint32_t row = 0;
  for (uint32_t dic = 0; dic < wa.dies_per_channel; dic++)
    for (uint32_t ch = 0; ch < wa.channels; ch++) row += good_planes(bad, dic * 8 + ch) * 4;
  return row;
}

/* Good units less the footer, rounded up to whole die-pages from the end */
static uint32_t wa_data_units(uint64_t bad) {
  uint32_t total = wa_row_units(bad) * wa.pages;
  uint32_t footer = (total + 255) / 256;
  uint32_t taken = 0;
  for (int32_t page = (int32_t)wa.pages - 1; page >= 0 && taken < footer; page--) {
    for (int32_t dic = (int32_t)wa.dies_per_channel - 1; dic >= 0 && taken < footer; dic--) {
      for (int32_t ch = (int32_t)wa.channels - 1; ch >= 0 && taken < footer; ch--) {
        taken += good_planes(bad, (uint32_t)dic * 8 + (uint32_t)ch) * 4;
      }
    }
  }
  return total - taken;
}

/* Superblocks 0 and 1 hold the anchor records and never data */
uint32_t wa_sb_capacity(uint32_t sb) {
  if (sb < 2) return 0;
  return wa_data_units(wa.sb[sb].bad_mask);
}

uint64_t wa_raw_units(void) {
  uint64_t n = 0;
  for (uint32_t b = 0; b < wa.blocks; b++) n += wa_sb_capacity(b);
  return n;
}

static uint32_t ceil_log2(uint32_t x) {
  uint32_t n = 0;
  while ((1ULL << n) < x) n++;
  return n;
}

static uint32_t wa_bucket(uint32_t valid) {
  uint32_t b = valid >> wa.bucket_shift;
  return b > 31 ? 31 : b;
}

static void wa_prepare(void) {
  if (wa.ready) return;
  wa.ready = 1;
  for (uint32_t b = 0; b < wa.blocks; b++) {
    wa.sb[b].capacity = wa_sb_capacity(b);
    wa.sb[b].lbas = (int32_t *)malloc(sizeof(int32_t) * (wa.sb[b].capacity ? wa.sb[b].capacity : 1));
    wa.sb[b].state = SB_FREE;
    wa.sb[b].free_order = ++wa.free_seq;
    if (wa.sb[b].capacity) wa.free_count++;
  }
  for (int b = 0; b < 32; b++) wa.tracked[b] = -1;
  wa.free_min = wa.free_count;

  /* buckets of the victim selector over S, the data units of a superblock without bad planes */
  wa.sb_units = wa_data_units(0);
  uint32_t lg = ceil_log2(wa.sb_units);
  wa.bucket_shift = lg > 5 ? lg - 5 : 0;
  wa.full_bucket = wa_bucket(wa.sb_units);

  wa_checkpoint(WA_N_CKPT_FORMAT);
}

/* Lowest erase count first, counts over 63 above the lowest free one taken as lowest + 63, then the one freed first */
static int32_t wa_take_free(void) {
  int32_t best = -1;
  uint32_t lowest = UINT32_MAX;
  for (uint32_t b = 0; b < wa.blocks; b++)
    if (wa.sb[b].state == SB_FREE && wa.sb[b].capacity) lowest = umin(lowest, wa.sb[b].erase_count);
  uint32_t best_count = 0;
  for (uint32_t b = 0; b < wa.blocks; b++) {
    if (wa.sb[b].state != SB_FREE || !wa.sb[b].capacity) continue;
    uint32_t count = umin(wa.sb[b].erase_count, lowest + 63);
    if (best < 0 || count < best_count || (count == best_count && wa.sb[b].free_order < wa.sb[best].free_order)) {
      best = (int32_t)b;
      best_count = count;
    }
  }
  if (best >= 0) {
    wa.sb[best].state = SB_OPEN;
    wa.sb[best].fill = 0;
    wa.sb[best].valid = 0;
    wa.free_count--;
    if (wa.free_count < wa.free_min) wa.free_min = wa.free_count;
  }
  return best;
}

static void wa_release(uint32_t sb) {
  wa.sb[sb].state = SB_FREE;
  wa.sb[sb].erase_count++;
  wa.sb[sb].free_order = ++wa.free_seq;
  wa.free_count++;
}

/* Tracked minimum of a bucket: a count event sets it if the bucket has none or the count is lower, and a superblock
   that leaves the bucket clears it if it was it */
static void wa_bucket_event(uint32_t sb) {
  wa_sb_t *s = &wa.sb[sb];
  if (s->stream == WA_SYS) return;
  uint32_t b = wa_bucket(s->valid);
  if (wa.tracked[b] < 0 || s->valid < wa.tracked_valid[b]) {
    wa.tracked[b] = (int32_t)sb;
    wa.tracked_valid[b] = s->valid;
  }
}

static void wa_bucket_leave(uint32_t sb, uint32_t valid) {
  uint32_t b = wa_bucket(valid);
  if (wa.tracked[b] == (int32_t)sb) wa.tracked[b] = -1;
}

/* A closed superblock whose count leaves its bucket joins the tail of the new one */
static void wa_invalidate(uint32_t lba) {
  int64_t l = wa.loc[lba];
  if (l < 0) return;
  uint32_t sb = (uint32_t)(l >> 20);
  uint32_t idx = (uint32_t)(l & 0xfffff);
  wa_sb_t *s = &wa.sb[sb];
  s->lbas[idx] = -1;
  int moved = s->state == SB_CLOSED && wa_bucket(s->valid - 1) != wa_bucket(s->valid);
  if (moved) {
    s->bucket_order = ++wa.bucket_seq;
    wa_bucket_leave(sb, s->valid);
  }
  s->valid--;
  if (s->state == SB_CLOSED) wa_bucket_event(sb);
  wa.loc[lba] = -1;
  wa.valid_total--;
}

/* The footer takes F = ceil(T/256) of its T good units. Its last die-page is programmed only on the planes that
   hold footer units, with pads after unit F - 1 in the last of them. */
static void wa_footer(uint32_t sb) {
  uint32_t footer = (wa_row_units(wa.sb[sb].bad_mask) * wa.pages + 255) / 256;
  wa.count[WA_N_FOOTER] += footer;
  wa.count[WA_N_FOOTER_PAD] += (4 - footer % 4) % 4;
}

static void wa_close(int stream) {
  wa_wp_t *wp = &wa.wp[stream];
  wa_sb_t *s = &wa.sb[wp->open];
  s->state = SB_CLOSED;
  s->close_order = ++wa.close_count;
  s->close_seq = wa.seq;
  s->bucket_order = ++wa.bucket_seq;
  wa_bucket_event((uint32_t)wp->open);
  wa_footer((uint32_t)wp->open);
  if (stream == WA_SYS) wa.sys_closed++;
  wp->open = wp->next;
  if (wp->open >= 0) wa.sb[wp->open].stream = (uint8_t)stream;
  wp->next = wa_take_free();
}

static int wa_open(int stream) {
  wa_wp_t *wp = &wa.wp[stream];
  if (wp->open >= 0) return 1;
  wp->open = wa_take_free();
  if (wp->open < 0) return 0;
  wa.sb[wp->open].stream = (uint8_t)stream;
  wp->next = wa_take_free();
  return 1;
}

/* End of the die-page that holds slot pos: slots follow placement order, die-pages change channel first */
static uint32_t wa_diepage_end(uint32_t sb, uint32_t pos) {
  uint64_t bad = wa.sb[sb].bad_mask;
  uint32_t row = wa_row_units(bad);
  if (!row) return pos + 1;
  uint32_t base = pos / row * row, r = pos % row, acc = 0;
  for (uint32_t dic = 0; dic < wa.dies_per_channel; dic++)
    for (uint32_t ch = 0; ch < wa.channels; ch++) {
      acc += good_planes(bad, dic * 8 + ch) * 4;
      if (r < acc) return base + acc;
    }
  return base + row;
}

/* Pads and system units take host credits, so the victim's relocations keep pace with them as with host writes */
static void wa_charge(uint64_t units) {
  if (wa.victim >= 0) wa.credit += (double)units * wa.pace;
}

/* Pad the rest of the stream's partly filled die-page */
static void wa_pad(int stream, int kind) {
  wa_wp_t *wp = &wa.wp[stream];
  if (wp->open < 0) return;
  wa_sb_t *s = &wa.sb[wp->open];
  if (s->fill == 0) return;
  uint32_t end = wa_diepage_end((uint32_t)wp->open, s->fill - 1);
  if (end > s->capacity) end = s->capacity;
  if (end <= s->fill) return;
  for (uint32_t i = s->fill; i < end; i++) s->lbas[i] = -1;
  wa.count[kind] += end - s->fill;
  wa_charge(end - s->fill);
  s->fill = end;
  if (s->fill >= s->capacity) wa_close(stream);
}

/* Returns 0 when no free superblock is left for the stream */
static int wa_place(int stream, uint32_t lba) {
  if (!wa_open(stream)) return 0;
  wa_wp_t *wp = &wa.wp[stream];
  wa_sb_t *s = &wa.sb[wp->open];
  s->lbas[s->fill] = (int32_t)lba;
  wa.loc[lba] = ((int64_t)wp->open << 20) | s->fill;
  s->fill++;
  s->valid++;
  wa.valid_total++;
  wa.seq++;
  if (s->fill == s->capacity) wa_close(stream);
  return 1;
}

/* One unit of the system stream, with the rest of its die-page padded when it goes with flush. The die-page is
   programmed when its last slot is bound or a unit with flush is. */
static void wa_sys_unit(int flush, int kind, int pad_kind) {
  if (!wa_open(WA_SYS)) return;
  uint32_t sb = (uint32_t)wa.wp[WA_SYS].open;
  wa_sb_t *s = &wa.sb[sb];
  uint32_t end = umin(wa_diepage_end(sb, s->fill), s->capacity);
  s->lbas[s->fill] = -1;
  s->fill++;
  wa.count[kind]++;
  wa_charge(1);
  if (kind == WA_N_JOURNAL) wa.journal_unprogrammed++;
  if (flush && end > s->fill) {
    for (uint32_t i = s->fill; i < end; i++) s->lbas[i] = -1;
    wa.count[pad_kind] += end - s->fill;
    wa_charge(end - s->fill);
    s->fill = end;
  }
  if (s->fill == end) wa.journal_unprogrammed = 0;
  if (s->fill >= s->capacity) wa_close(WA_SYS);
}

/* Journal. A full unit carries flush when it takes the ring's last place. Programs complete at once here, so the
   limit of one early unit in flight never binds. */
static void wa_journal_hand(int flush) {
  wa.journal_records = 0;
  wa_sys_unit(flush, WA_N_JOURNAL, WA_N_PAD_JOURNAL);
}

static void wa_journal_record(void) {
  if (!wa.journal_on) return;
  wa.seq++;
  if (++wa.journal_records == 128) wa_journal_hand(wa.journal_unprogrammed + 1 >= wa.journal_places);
}

/* A flush, a FUA write, the erase barrier or a checkpoint waits on the journal: the open unit goes early, or an
   empty unit with flush gets an earlier unit's die-page programmed */
static void wa_journal_wait(void) {
  if (!wa.journal_on) return;
  if (wa.journal_records || wa.journal_unprogrammed) wa_journal_hand(1);
}

/* Every erase of a victim or a released superblock first has its erase record programmed: the record joins the open
   unit (it takes no sequence number), and the erase waits on the journal like a flush. The releases of one checkpoint
   put their records in together and wait once. */
static void wa_erase_record(void) {
  if (wa.journal_on && ++wa.journal_records == 128) wa_journal_hand(wa.journal_unprogrammed + 1 >= wa.journal_places);
}

static void wa_erase(uint32_t sb) {
  wa_erase_record();
  wa_journal_wait();
  wa_release(sb);
}

static int wa_victim_target(int32_t victim) {
  return (wa.sb[victim].stream == WA_HOST || !wa.cold_en) ? WA_GC : WA_COLD;
}

/* A waiting barrier or checkpoint pads the data streams that see no commit meanwhile. Host writes keep coming, so
   only the GC and cold streams are taken as idle, each unless the current victim relocates into it. */
static void wa_pad_idle(void) {
  for (int stream = WA_GC; stream <= WA_COLD; stream++) {
    if (wa.victim >= 0 && wa_victim_target(wa.victim) == stream) continue;
    wa_pad(stream, stream == WA_GC ? WA_N_PAD_GC : WA_N_PAD_COLD);
  }
}

/* Checkpoint: two copies of the map table, the superblock table image and the bad-block table (one unit per 128
   superblocks each), the last unit of each copy with flush, then two copies of the record, each with flush, and the
   anchor. Up to 64 system superblocks closed at or before C are released, the rest by the next checkpoint. */
static void wa_checkpoint(int trigger) {
  uint32_t *release = (uint32_t *)malloc(sizeof(uint32_t) * (wa.blocks ? wa.blocks : 1));
  uint32_t n = 0;
  for (uint32_t b = 0; b < wa.blocks; b++)
    if (wa.sb[b].state == SB_CLOSED && wa.sb[b].stream == WA_SYS && n < 64) release[n++] = b;
  wa.count[trigger]++;
  wa.ckpt_host_units = 0;
  wa_journal_wait();

  uint32_t map_units = (uint32_t)(((uint64_t)wa.lba_count * 4 + 4095) / 4096);
  uint32_t table_units = (wa.blocks + 127) / 128;
  for (int copy = 0; copy < 2; copy++) {
    for (uint32_t i = 0; i < map_units; i++) wa_sys_unit(0, WA_N_CKPT_MAP, WA_N_PAD_CKPT);
    for (uint32_t i = 0; i < table_units; i++) wa_sys_unit(0, WA_N_CKPT_SBT, WA_N_PAD_CKPT);
    for (uint32_t i = 0; i < table_units; i++) wa_sys_unit(i + 1 == table_units, WA_N_CKPT_BBT, WA_N_PAD_CKPT);
  }

  wa_pad_idle();
  wa_sys_unit(1, WA_N_CKPT_RECORD, WA_N_PAD_CKPT);
  wa_sys_unit(1, WA_N_CKPT_RECORD, WA_N_PAD_CKPT);
  wa.count[WA_N_ANCHOR]++;

  for (uint32_t i = 0; i < n; i++) wa_erase_record();
  if (n) wa_journal_wait();
  for (uint32_t i = 0; i < n; i++) {
    wa_release(release[i]);
    wa.sys_closed--;
  }
  free(release);
}

/* The watermark controller asks for a checkpoint while more than CKPT_SB + 1 closed system superblocks wait, and
   asks again only after it has run, so one is served per command here */
static void wa_sys_bound(void) {
  if (wa.ready && wa.sys_closed > wa.ckpt_sb + 1) wa_checkpoint(WA_N_CKPT_SYS_BOUND);
}

/* Watermarks as the specification defines them, from effective OP and the victim valid ratio.
   Registers and fields as in the interface document. */
static void wa_watermarks(void) {
  if (!wa.policy) {
    wa.start_on_cur = wa.start_on;
    wa.start_off_cur = wa.start_off;
    return;
  }
  uint64_t free_units = wa.raw_units > wa.valid_total ? wa.raw_units - wa.valid_total : 0;
  uint64_t op = (uint64_t)(((unsigned __int128)free_units * wa.recip) >> wa.recip_shift);
  if (op > 0xFFFF) op = 0xFFFF;
  uint32_t start_min = wa.span & 0xFF, start_max = (wa.span >> 8) & 0xFF;
  uint32_t stop_min = (wa.span >> 16) & 0xF, urgent_hyst = (wa.span >> 20) & 0xF;
  uint32_t gc_room = (wa.span >> 24) & 0xF, sys_room = (wa.span >> 28) & 0xF;
  uint32_t start_gain = wa.gain & 0xFFFF, stop_gain = wa.gain >> 16;
  uint32_t sb_total = wa.meter & 0x1FFF, ckpt = (wa.meter >> 16) & 0x1F;
  uint32_t room = wa.reserve + umax(gc_room, 2) + sys_room + ckpt;
  uint32_t urgent_on = umax(wa.urgent_floor & 0x1FFF, room + 1);
  uint32_t urgent_off = umax((wa.urgent_floor >> 16) & 0x1FFF, urgent_on + umax(urgent_hyst, 1));
  /* cap: superblocks of raw capacity less those the valid units fill once packed to the full bucket's lowest
     count, the open and pre-opened superblocks of every write point and CKPT_SB + 1 closed system superblocks,
     and never below the reserve plus two */
  uint32_t full_units = wa.full_bucket << wa.bucket_shift;
  uint64_t total = wa.sb_units ? wa.raw_units / wa.sb_units : 0x1FFF;
  uint64_t packed = full_units ? wa.valid_total / full_units : 0x1FFF;
  if (total > 0x1FFF) total = 0x1FFF;
  if (packed > 0x1FFF) packed = 0x1FFF;
  uint64_t held = packed + 2 * (wa.cold_en ? 4 : 3) + ckpt + 1;
  uint32_t limit = umax(wa.reserve + 2, total > held ? (uint32_t)(total - held) : 0);
  urgent_on = umin(urgent_on, limit - 1);
  urgent_off = umin(urgent_off, limit);
  uint32_t span = umin(start_max, umax(1, start_min + (uint32_t)((op * start_gain) >> 16)));
  uint32_t spare = (uint32_t)((op * sb_total) >> 16);
  uint32_t hold = 2 + 2 * umax(gc_room, 2) + sys_room;
  uint32_t reach = spare > hold ? (spare - hold) / 2 : 0;
  uint32_t start_raw = umax(wa.start_floor & 0x1FFF, urgent_off + span);
  uint32_t stop_raw = umax((wa.start_floor >> 16) & 0x1FFF,
                           start_raw + umax(stop_min, 1) + (uint32_t)(((uint64_t)(0xFFFF - wa.ratio) * stop_gain) >> 16));
  uint32_t off = umin(stop_raw, umax(reach, urgent_off + 2));
  wa.urgent_on_cur = urgent_on;
  wa.urgent_off_cur = urgent_off;
  wa.start_off_cur = off;
  wa.start_on_cur = umin(start_raw, off - 1);
}

static void wa_fold_ratio(uint32_t valid) {
  uint32_t u = wa.sb_units ? (uint32_t)(((uint64_t)valid << 16) / wa.sb_units) : 0xFFFF;
  if (u > 0xFFFF) u = 0xFFFF;
  int32_t delta = ((int32_t)u - (int32_t)wa.ratio) >> ((wa.meter >> 24) & 0xF);
  wa.ratio = (uint32_t)((int32_t)wa.ratio + delta);
}

void wa_policy(uint32_t raw_units, uint32_t raw_recip, uint32_t span, uint32_t gain, uint32_t meter,
               uint32_t reserve, uint32_t start_floor, uint32_t urgent_floor) {
  wa.policy = 1;
  wa.raw_units = raw_units;
  wa.recip = raw_recip & 0xFFFFFF;
  wa.recip_shift = (raw_recip >> 24) & 0x3F;
  wa.span = span;
  wa.gain = gain;
  wa.meter = meter;
  wa.reserve = reserve;
  wa.start_floor = start_floor;
  wa.urgent_floor = urgent_floor;
  wa.ckpt_sb = (meter >> 16) & 0x1F;
  wa_watermarks();
}

double wa_mean_victim_valid(void) { return wa.stat_picks ? (double)wa.stat_pick_valid / wa.stat_picks : 0.0; }
double wa_mean_free(void) { return wa.stat_writes ? (double)wa.stat_free_sum / wa.stat_writes : 0.0; }

uint32_t wa_start_on(void) { return wa.start_on_cur; }
uint32_t wa_start_off(void) { return wa.start_off_cur; }
uint32_t wa_urgent_cur(void) { return (wa.urgent_off_cur << 16) | wa.urgent_on_cur; }

void wa_victim_policy(int cost_benefit) { wa.cost_benefit = cost_benefit; }

/* Greedy takes the lowest non-empty bucket's tracked minimum where its count is below the head's, else the head.
   Cost-benefit scores the tracked minimum, or the head, of each of the four lowest by (S - c) x age / c, with the
   age in sequence numbers since the close, saturated to 32 bits. The scores are compared exactly, and the lower
   bucket wins a tie. The bucket of a full superblock is never used. */
static int32_t wa_pick_victim(void) {
  int32_t head[32];
  for (int b = 0; b < 32; b++) head[b] = -1;
  for (uint32_t i = 0; i < wa.blocks; i++) {
    wa_sb_t *s = &wa.sb[i];
    if (s->state != SB_CLOSED || s->stream == WA_SYS) continue;
    uint32_t b = wa_bucket(s->valid);
    if (b == wa.full_bucket) continue;
    if (head[b] < 0 || s->bucket_order < wa.sb[head[b]].bucket_order) head[b] = (int32_t)i;
  }
  int32_t best = -1;
  uint64_t best_gain = 0, best_valid = 1;
  int candidates = 0;
  for (int b = 0; b < 32 && candidates < 4; b++) {
    if (head[b] < 0) continue;
    int32_t tracked = wa.tracked[b];
    if (!wa.cost_benefit)
      return (tracked >= 0 && wa.sb[tracked].valid < wa.sb[head[b]].valid) ? tracked : head[b];
    candidates++;
    int32_t pick = tracked >= 0 ? tracked : head[b];
    wa_sb_t *s = &wa.sb[pick];
    if (!s->valid) {
      if (best < 0 || best_valid) {
        best = pick;
        best_valid = 0;
      }
      continue;
    }
    uint64_t age = wa.seq - s->close_seq;
    if (age > UINT32_MAX) age = UINT32_MAX;
    uint64_t gain = (uint64_t)(wa.sb_units > s->valid ? wa.sb_units - s->valid : 0) * age;
    /* gain / valid > best_gain / best_valid */
    if (best < 0 || (best_valid && (unsigned __int128)gain * best_valid > (unsigned __int128)best_gain * s->valid)) {
      best = pick;
      best_gain = gain;
      best_valid = s->valid;
    }
  }
  return best;
}

/* Relocate one valid unit of the current victim; returns 0 when the victim has none left */
static int wa_relocate_next(void) {
  wa_sb_t *s = &wa.sb[wa.victim];
  int target = wa_victim_target(wa.victim);
  while (wa.victim_pos < s->fill) {
    int32_t lba = s->lbas[wa.victim_pos++];
    if (lba < 0) continue;
    wa_invalidate((uint32_t)lba);
    if (!wa_place(target, (uint32_t)lba)) return 0;
    wa.count[WA_N_GC]++;
    if (target == WA_COLD) wa.count[WA_N_COLD]++;
    return 1;
  }
  return 0;
}

static void wa_gc_state(void) {
  wa_watermarks();
  if (wa.free_count < wa.start_on_cur) wa.gc_active = 1;
  if (wa.free_count >= wa.start_off_cur && wa.victim < 0) wa.gc_active = 0;
  if (wa.futile && wa.free_count < wa.futile_free) wa.futile = 0;
}

/* Host writes granted for a victim: S - c, plus the proportional term on the free count's distance from
   start_on - 1, of which a negative one takes at most half */
static void wa_start_victim(void) {
  if (!wa.gc_active || wa.futile || wa.victim >= 0) return;
  int32_t v = wa_pick_victim();
  if (v < 0) return;
  wa.victim = v;
  wa.victim_pos = 0;
  wa_bucket_leave((uint32_t)v, wa.sb[v].valid);
  wa.sb[v].state = SB_OPEN;
  uint32_t valid = wa.sb[v].valid;
  uint32_t frees = wa.sb_units > valid ? wa.sb_units - valid : 0;
  wa_fold_ratio(valid);
  wa.stat_picks++;
  wa.stat_pick_valid += valid;
  wa.count[WA_N_VICTIMS]++;
  if (wa.policy && valid + (wa.sb_units >> 5) >= wa.sb_units) {
    wa.futile = 1;
    wa.futile_free = wa.free_count;
  }
  double grant = (double)frees;
  if (wa.policy && valid) {
    int32_t e = (int32_t)wa.free_count - ((int32_t)wa.start_on_cur - 1);
    if (e > 7) e = 7;
    if (e < -8) e = -8;
    int64_t term = (int64_t)e * (int64_t)(wa.sb_units >> ((wa.meter >> 28) & 0xF));
    if (term < -(int64_t)(frees / 2)) term = -(int64_t)(frees / 2);
    grant = (double)((int64_t)frees + term);
  }
  wa.pace = grant > 0.0 ? (double)valid / grant : 1e9;
  wa.credit = 0.0;
}

/* The erase barrier waits on the journal and on the data streams' partly filled die-pages */
static void wa_finish_victim(void) {
  wa_erase((uint32_t)wa.victim);
  wa.victim = -1;
  wa.credit = 0.0;
  wa_gc_state();
  wa_start_victim();
  wa_pad_idle();
}

/* Victims are relocated at the pace of the host writes: a victim with valid fraction u grants the host (1-u) of a
   superblock while its u is relocated, so host overwrites that land during the relocation save work. At one free
   superblock or fewer the victim is finished at once. */
static void wa_collect(void) {
  wa_gc_state();
  wa_start_victim();
  if (wa.victim < 0) return;
  wa.credit += wa.pace;
  int urgent = wa.free_count <= 1;
  while (wa.victim >= 0 && (wa.credit >= 1.0 || urgent)) {
    if (!wa_relocate_next()) {
      wa_finish_victim();
      break;
    }
    wa.credit -= 1.0;
  }
}

void wa_host_write(uint32_t lba) {
  int fua = wa.fua_next;
  wa.fua_next = 0;
  wa_prepare();
  if (lba >= wa.lba_count) return;
  wa_invalidate(lba);
  if (!wa_place(WA_HOST, lba)) return;
  wa.count[WA_N_HOST]++;
  wa.stat_writes++;
  wa.stat_free_sum += wa.free_count;
  if (fua) {
    wa_pad(WA_HOST, WA_N_PAD_HOST);
    wa_journal_wait();
  }
  wa_collect();
  if (wa.ckpt_periodic && wa.ckpt_interval && ++wa.ckpt_host_units >= wa.ckpt_interval)
    wa_checkpoint(WA_N_CKPT_INTERVAL);
  wa_sys_bound();
}

void wa_trim(uint32_t lba, uint32_t count) {
  wa_prepare();
  if (count == 0 || (uint64_t)lba + count > wa.lba_count) return;
  for (uint64_t l = lba; l < (uint64_t)lba + count; l++) wa_invalidate((uint32_t)l);
  wa_journal_record();
  wa_sys_bound();
}

/* A flush pads the host stream's partly filled die-page at once */
void wa_flush(void) {
  if (!wa.sb) return;
  wa_prepare();
  wa_pad(WA_HOST, WA_N_PAD_HOST);
  wa_journal_wait();
  wa_sys_bound();
}

/* A FUA write pads the die-page of its own unit, which is placed next */
void wa_fua(void) {
  if (wa.sb) wa.fua_next = 1;
}

void wa_ckpt_request(void) {
  if (!wa.sb || !wa.ready) return;
  wa_checkpoint(WA_N_CKPT_REQUEST);
  wa_sys_bound();
}

/* The layout after a cut is not rebuilt here; only the rebuild's checkpoint is written */
void wa_rebuild_done(void) {
  if (!wa.sb) return;
  wa_prepare();
  wa_checkpoint(WA_N_CKPT_REBUILD);
}

void wa_durability(uint32_t ckpt_interval, int periodic, uint32_t journal_units) {
  wa.ckpt_interval = ckpt_interval;
  wa.ckpt_periodic = periodic;
  wa.journal_on = journal_units != 0;
  wa.journal_places = journal_units < 32 ? journal_units : 32;
}

void wa_mark(void) {
  memcpy(wa.mark, wa.count, sizeof(wa.mark));
  wa.stat_picks = wa.stat_pick_valid = wa.stat_free_sum = wa.stat_writes = 0;
}

uint64_t wa_count(int kind) { return (kind >= 0 && kind < WA_N_COUNTS) ? wa.count[kind] - wa.mark[kind] : 0; }
uint64_t wa_host_units(void) { return wa_count(WA_N_HOST); }
uint64_t wa_gc_units(void) { return wa_count(WA_N_GC); }
uint32_t wa_free_min(void) { return wa.free_min; }
