#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* encodings */
enum { OP_RDS = 0, OP_RDX = 1, OP_UPG = 2 };
enum { RSP_DATAS = 0, RSP_DATAE = 1, RSP_DATAM = 2, RSP_GRANTX = 3, RSP_WBACK = 4 };
enum { SNP_SHARED = 0, SNP_INV = 1 };
enum { SRSP_SNPACK = 0, SRSP_SNPACKDATA = 1, SRSP_WBDATA = 2, SRSP_GRANTACK = 3 };
enum {
  M_GETS = 1, M_GETX = 2, M_UPG = 3, M_FWDGETS = 4, M_FWDGETX = 5, M_INV = 6,
  M_UNBLOCK = 8, M_FWDACK = 9, M_SHACK = 10, M_INVACK = 11, M_NACKSD = 12, M_CLRESET = 13,
  M_GRANTX = 16, M_NACK = 17, M_WBACK = 18, M_CLRESETACK = 19,
  M_DATA = 24, M_SHWB = 25, M_PUTM = 26
};
enum { V_REQ = 0, V_FWD = 1, V_RSP = 2, V_DAT = 3 };
enum { G_NONE = 0, G_S = 1, G_E = 2, G_M = 3 };
enum { CL_I = 0, CL_S = 1, CL_E = 2, CL_M = 3 };

#define NCORE 8
#define NID 8
#define NRAC 64
#define NWBB 16
#define NSNPTAG 128
#define HOME 8
#define HDR_W 94
#define SEQ_WINDOW 128
#define CRESET_RESEND 4096
#define MAXC 16
#define MAXF 4

/* header field positions, least significant bit first */
#define F_DIRTY 0
#define F_GRANT 1
#define F_DST_EPOCH 3
#define F_SEQ 5
#define F_TAG 21
#define F_ADDR 41
#define F_DST 81
#define F_SRC 85
#define F_TYPE 89

typedef struct {
  uint32_t w[16];
} val_t;

/* a forward as one alternative of a line sees it */
enum { FS_PENDING = 1, FS_COMMIT = 2 };
typedef struct {
  uint32_t fid;
  uint32_t data_cycle;
  uint8_t status;
  uint8_t home;
  uint8_t data;
  uint8_t grant;
  uint8_t poison;
  uint8_t pad[3];
  val_t value;
} fslot_t;

/* one possible state of a line; the model keeps every state the observed
   messages still allow, since internal steps of the block are not visible */
typedef struct {
  uint8_t cl;
  uint8_t sharers;
  uint8_t recent_wb;
  uint8_t wback_owed;
  int8_t excl;
  uint8_t poison;
  uint8_t evicted;
  uint8_t in_wbb;
  uint8_t wbb_poison;
  uint8_t pad[3];
  val_t value;
  val_t wbb_value;
  fslot_t fwd[MAXF];
} cfg_t;

typedef struct line_s {
  uint64_t addr;
  int rac;
  int unblock;
  uint32_t unblock_tag;
  struct line_s *unblock_next;
  int64_t s_until[NCORE];
  int ncfg;
  cfg_t cfg[MAXC];
} line_t;

typedef struct {
  uint8_t type;
  uint8_t maybe;
  uint8_t src;
  uint16_t seq;
  uint32_t tag;
  uint64_t addr;
  int64_t cycle;
} fwd_t;

enum { RAC_FREE = 0, RAC_WAIT, RAC_NACKED, RAC_UNBLOCK };
typedef struct {
  uint8_t state;
  uint8_t type;
  uint8_t gen;
  uint8_t attempt;
  uint8_t esc;
  uint8_t gen_known;
  uint32_t tag;
  uint64_t addr;
  /* lines whose Unblock the entry owes, oldest first */
  line_t *owed_head, *owed_tail;
} rac_t;

typedef struct {
  uint8_t busy;
  uint8_t gen;
  uint8_t gen_known;
  uint64_t addr;
} wbb_t;

enum { RQ_FREE = 0, RQ_ACTIVE, RQ_HALF, RQ_GRANTED };
typedef struct {
  uint8_t state;
  uint8_t op;
  uint8_t maybe;
  uint64_t addr;
  int64_t cycle;
} creq_t;

typedef struct {
  uint8_t active;
  uint8_t orphan;
  uint8_t op;
  uint8_t id;
  uint8_t poison;
  uint64_t addr;
  uint32_t data[8];
} half_t;

typedef struct {
  uint8_t valid;
  uint8_t op;
  uint64_t addr;
} snp_t;

typedef struct {
  uint8_t active;
  uint8_t op;
  uint8_t tag;
  uint8_t poison;
  uint64_t addr;
  uint32_t data[8];
} shalf_t;

enum { PH_UNKNOWN = 0, PH_RESET, PH_SWEEP, PH_OPEN };

/* model state */
static int reduced;
static int sweep_cycles = 256;
static int64_t now;
static int phase;
static int sweep;
static int cluster_id;
static int epoch, epoch_known;
static int por_in_reset;
static int creset_sent, creset_acked;
static int64_t creset_cycle, creset_ack_cycle;
/* first core request after the ack, 0 for none */
static int64_t creset_req_cycle;

static line_t **table;
static int table_bits, table_used;

static fwd_t *fwds;
static uint32_t nfwd, fwd_cap;
static uint8_t seen[65536];
static uint32_t seq_fid[65536];
static uint16_t base_min, base_max;

static rac_t rac[NRAC];
static wbb_t wbb[NWBB];
static creq_t req[NCORE][NID];
static creq_t held[NCORE][NID];
static half_t rsp_half[NCORE];
static snp_t snp[NCORE][NSNPTAG];
static shalf_t srsp_half[NCORE];

/* reporting */
#define EQ_N 256
#define EQ_LEN 768
static char equeue[EQ_N][EQ_LEN];
static int eq_head, eq_tail;
static long violations;
static int expect_mode;
static int trace;
static char errbuf[EQ_LEN];

enum {
  ST_CORE_REQ, ST_CORE_RSP, ST_CORE_SNP, ST_CORE_SRSP, ST_FAB_OUT, ST_FAB_IN,
  ST_IN_DROPPED, ST_FWD_ACCEPTED, ST_FWD_MAYBE, ST_FILLS, ST_CFG_OVERFLOW,
  ST_POISON_SEEN, ST_CORE_ILLEGAL, ST_MAX_CFG, ST_RESETS, ST_N
};
static long stats[ST_N];

static const char *msg_name(int t) {
  switch (t) {
    case M_GETS: return "GetS";
    case M_GETX: return "GetX";
    case M_UPG: return "Upg";
    case M_FWDGETS: return "FwdGetS";
    case M_FWDGETX: return "FwdGetX";
    case M_INV: return "Inv";
    case M_UNBLOCK: return "Unblock";
    case M_FWDACK: return "FwdAck";
    case M_SHACK: return "ShAck";
    case M_INVACK: return "InvAck";
    case M_NACKSD: return "NackSD";
    case M_CLRESET: return "ClusterReset";
    case M_GRANTX: return "GrantX";
    case M_NACK: return "Nack";
    case M_WBACK: return "WbAck";
    case M_CLRESETACK: return "ClusterResetAck";
    case M_DATA: return "Data";
    case M_SHWB: return "ShWb";
    case M_PUTM: return "PutM";
    default: return "type?";
  }
}

static const char *rsp_name(int op) {
  static const char *n[] = {"DataS", "DataE", "DataM", "GrantX", "WbAck", "op5", "op6", "op7"};
  return n[op & 7];
}

static const char *req_name(int op) {
  static const char *n[] = {"RdS", "RdX", "Upg", "op3"};
  return n[op & 3];
}

static const char *vnet_name(int v) {
  static const char *n[] = {"REQ", "FWD", "RSP", "DAT"};
  return n[v & 3];
}

static const char *cl_name(int c) {
  static const char *n[] = {"I", "S", "E", "M"};
  return n[c & 3];
}

static void violation(const char *chan, const char *fmt, ...) {
  char text[EQ_LEN - 96];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(text, sizeof text, fmt, ap);
  va_end(ap);
  violations++;
  if ((eq_tail + 1) % EQ_N == eq_head) eq_head = (eq_head + 1) % EQ_N;
  snprintf(equeue[eq_tail], EQ_LEN, "cycle %lld, %s: %s", (long long)now, chan, text);
  eq_tail = (eq_tail + 1) % EQ_N;
}

/* bits and values */
static uint64_t bits(const svBitVecVal *v, int lo, int n) {
  uint64_t r = 0;
  int i;
  for (i = 0; i < n; i++)
    if ((v[(lo + i) >> 5] >> ((lo + i) & 31)) & 1u) r |= 1ull << i;
  return r;
}

static uint32_t crc_bits(uint32_t crc, const svBitVecVal *v, int n) {
  int i;
  for (i = n - 1; i >= 0; i--) {
    uint32_t b = (v[i >> 5] >> (i & 31)) & 1u;
    uint32_t feedback = (crc >> 31) ^ b;
    crc <<= 1;
    if (feedback) crc ^= 0x04C11DB7u;
  }
  return crc;
}

static uint32_t crc_of(const svBitVecVal *hdr, const svBitVecVal *data, int poison, int dat) {
  uint32_t crc = crc_bits(0xFFFFFFFFu, hdr, HDR_W);
  if (dat) {
    uint32_t feedback;
    crc = crc_bits(crc, data, 512);
    feedback = (crc >> 31) ^ (uint32_t)(poison & 1);
    crc <<= 1;
    if (feedback) crc ^= 0x04C11DB7u;
  }
  return crc;
}

typedef struct {
  int type, src, dst, dst_epoch, grant, dirty;
  uint32_t seq;
  uint64_t addr;
  uint32_t tag;
  int t_cluster, t_epoch, t_entry, t_gen, t_attempt, t_esc;
} hdr_t;

static void decode(const svBitVecVal *v, hdr_t *h) {
  h->dirty = (int)bits(v, F_DIRTY, 1);
  h->grant = (int)bits(v, F_GRANT, 2);
  h->dst_epoch = (int)bits(v, F_DST_EPOCH, 2);
  h->seq = (uint32_t)bits(v, F_SEQ, 16);
  h->tag = (uint32_t)bits(v, F_TAG, 20);
  h->addr = bits(v, F_ADDR, 40);
  h->dst = (int)bits(v, F_DST, 4);
  h->src = (int)bits(v, F_SRC, 4);
  h->type = (int)bits(v, F_TYPE, 5);
  h->t_esc = (int)(h->tag & 1);
  h->t_attempt = (int)((h->tag >> 1) & 15);
  h->t_gen = (int)((h->tag >> 5) & 15);
  h->t_entry = (int)((h->tag >> 9) & 63);
  h->t_epoch = (int)((h->tag >> 15) & 3);
  h->t_cluster = (int)((h->tag >> 17) & 7);
}

static void tag_text(char *out, size_t n, uint32_t tag) {
  snprintf(out, n, "{cluster %u epoch %u entry %u gen %u attempt %u esc %u}", (tag >> 17) & 7,
           (tag >> 15) & 3, (tag >> 9) & 63, (tag >> 5) & 15, (tag >> 1) & 15, tag & 1);
}

static int beat_diff(const uint32_t *model, const uint32_t *seen_data, char *why, size_t n,
                     int beat) {
  int i;
  for (i = 0; i < 8; i++)
    if (model[i] != seen_data[i]) {
      snprintf(why, n, "beat %d word %d = 0x%08x, seen 0x%08x", beat, i, model[i], seen_data[i]);
      return 1;
    }
  return 0;
}

/* line table */
static void table_free(void) {
  int i;
  if (table) {
    for (i = 0; i < (1 << table_bits); i++) free(table[i]);
    free(table);
  }
  table = NULL;
  table_bits = 0;
  table_used = 0;
}

static uint32_t hash(uint64_t addr) {
  return (uint32_t)((addr * 0x9E3779B97F4A7C15ull) >> (64 - table_bits));
}

static line_t *find_line(uint64_t addr) {
  uint32_t i, mask;
  if (!table) return NULL;
  mask = (1u << table_bits) - 1;
  for (i = hash(addr);; i = (i + 1) & mask) {
    if (!table[i]) return NULL;
    if (table[i]->addr == addr) return table[i];
  }
}

static void table_insert(line_t *l) {
  uint32_t i, mask = (1u << table_bits) - 1;
  for (i = hash(l->addr); table[i]; i = (i + 1) & mask) {
  }
  table[i] = l;
}

static line_t *get_line(uint64_t addr) {
  line_t *l = find_line(addr);
  int k;
  if (l) return l;
  if (!table || (table_used + 1) * 4 > (1 << table_bits) * 3) {
    line_t **old = table;
    int old_bits = table_bits, i;
    table_bits = old ? old_bits + 1 : 10;
    table = (line_t **)calloc((size_t)1 << table_bits, sizeof(line_t *));
    if (old) {
      for (i = 0; i < (1 << old_bits); i++)
        if (old[i]) table_insert(old[i]);
      free(old);
    }
  }
  l = (line_t *)calloc(1, sizeof(line_t));
  l->addr = addr;
  l->rac = -1;
  l->unblock = -1;
  for (k = 0; k < NCORE; k++) l->s_until[k] = -1;
  l->ncfg = 1;
  l->cfg[0].excl = -1;
  table_insert(l);
  table_used++;
  return l;
}

/* alternatives of a line */
static int add_cfg(line_t *l, const cfg_t *c) {
  int i;
  for (i = 0; i < l->ncfg; i++)
    if (memcmp(&l->cfg[i], c, sizeof *c) == 0) return 0;
  if (l->ncfg == MAXC) {
    stats[ST_CFG_OVERFLOW]++;
    return 0;
  }
  l->cfg[l->ncfg++] = *c;
  if (l->ncfg > stats[ST_MAX_CFG]) stats[ST_MAX_CFG] = l->ncfg;
  return 1;
}

static void slot_remove(cfg_t *c, int s) {
  int i;
  for (i = s; i < MAXF - 1; i++) c->fwd[i] = c->fwd[i + 1];
  memset(&c->fwd[MAXF - 1], 0, sizeof(fslot_t));
}

static void set_invalid(cfg_t *c) {
  c->cl = CL_I;
  c->poison = 0;
  memset(&c->value, 0, sizeof c->value);
}

/* a forward takes effect: returns 1 if the alternative changed, 0 if the
   forward must still wait for L1 copies to be recalled */
static int commit(cfg_t *c, int s) {
  fslot_t *sl = &c->fwd[s];
  const fwd_t *f = &fwds[sl->fid];
  int wb = c->in_wbb || c->evicted;
  switch (f->type) {
    case M_FWDGETS:
    case M_FWDGETX:
      if (wb) {
        sl->status = FS_COMMIT;
        sl->data = 1;
        sl->grant = f->type == M_FWDGETS ? G_S : G_M;
        sl->home = f->type == M_FWDGETS ? M_SHWB : M_FWDACK;
        sl->value = c->wbb_value;
        sl->poison = c->wbb_poison ? 1 : 0;
        return 1;
      }
      if (c->cl == CL_E || c->cl == CL_M) {
        if (c->excl >= 0) return 0;
        if (f->type == M_FWDGETX && c->sharers) return 0;
        sl->status = FS_COMMIT;
        sl->data = 1;
        sl->value = c->value;
        sl->poison = c->poison ? 1 : 0;
        if (f->type == M_FWDGETS) {
          sl->grant = G_S;
          sl->home = c->cl == CL_M ? M_SHWB : M_SHACK;
          c->cl = CL_S;
        } else {
          sl->grant = c->cl == CL_M ? G_M : G_E;
          sl->home = M_FWDACK;
          set_invalid(c);
        }
        return 1;
      }
      if (c->cl == CL_I) {
        sl->status = FS_COMMIT;
        sl->home = M_NACKSD;
        return 1;
      }
      slot_remove(c, s);
      return 1;
    case M_INV:
      if (wb) {
        sl->status = FS_COMMIT;
        sl->home = M_INVACK;
        set_invalid(c);
        return 1;
      }
      if (c->cl == CL_E || c->cl == CL_M) {
        slot_remove(c, s);
        return 1;
      }
      if (c->cl == CL_S && (c->sharers || c->excl >= 0)) return 0;
      sl->status = FS_COMMIT;
      sl->home = M_INVACK;
      set_invalid(c);
      return 1;
    default:
      slot_remove(c, s);
      return 1;
  }
}

static int quiet_line(const line_t *l, const cfg_t *c) {
  return c->sharers == 0 && c->excl < 0 && !c->evicted && !c->in_wbb && l->rac < 0;
}

/* every state reachable through steps the ports do not show: a forward taking
   effect, a clean line dropped as a victim, a dirty victim moved to the
   write-back buffer */
static void closure(line_t *l) {
  int i, s;
  for (i = 0; i < l->ncfg; i++) {
    cfg_t c = l->cfg[i], n;
    for (s = 0; s < MAXF && c.fwd[s].fid; s++) {
      if (c.fwd[s].status != FS_PENDING) continue;
      n = c;
      if (commit(&n, s)) add_cfg(l, &n);
      if (fwds[c.fwd[s].fid].maybe) {
        n = c;
        slot_remove(&n, s);
        add_cfg(l, &n);
      }
    }
    if (quiet_line(l, &c) && (c.cl == CL_S || c.cl == CL_E)) {
      n = c;
      set_invalid(&n);
      add_cfg(l, &n);
    }
    if (quiet_line(l, &c) && c.cl == CL_M) {
      n = c;
      n.evicted = 1;
      n.wbb_value = c.value;
      n.wbb_poison = c.poison ? 1 : 0;
      set_invalid(&n);
      add_cfg(l, &n);
    }
  }
}

/* the last cycle at which each core may have held S in a cluster that held S */
static void note_s(line_t *l) {
  int i, k;
  for (i = 0; i < l->ncfg; i++)
    if (l->cfg[i].cl == CL_S)
      for (k = 0; k < NCORE; k++)
        if ((l->cfg[i].sharers >> k) & 1) l->s_until[k] = now;
}

/* line events */
enum {
  EV_RSP, EV_WBACK, EV_SNP, EV_REQ, EV_FWD_HOME, EV_FWD_DATA, EV_PUTM,
  EV_FILL, EV_GRANTX_IN, EV_WBDATA, EV_SNPRSP, EV_WBACK_IN, EV_FWD_NEW
};

typedef struct {
  int kind;
  int core;
  int op;
  int type;
  int grant;
  int poison;
  int snp_op;
  int nwait;
  struct {
    uint8_t core, op;
    int64_t cycle;
  } wait[NCORE * NID];
  uint32_t tag;
  uint32_t fid;
  uint32_t data[16];
} ev_t;

static int fid_matches(const ev_t *e, uint32_t fid) {
  const fwd_t *f = &fwds[fid];
  return f->tag == e->tag;
}

static int cfg_legal(const line_t *l, const cfg_t *c, const ev_t *e, char *why, size_t n) {
  int bit = 1 << (e->core & 7), s, others;
  (void)l;
  switch (e->kind) {
    case EV_RSP:
      if (c->cl == CL_I) {
        snprintf(why, n, "no %s, since the cluster does not hold the line", rsp_name(e->op));
        return 0;
      }
      others = (c->sharers | (c->excl >= 0 ? 1 << c->excl : 0)) & ~bit;
      if (e->op == RSP_DATAS && c->excl >= 0 && c->excl != e->core) {
        snprintf(why, n, "SnpShared to core %d before DataS, since it may hold the line exclusive",
                 c->excl);
        return 0;
      }
      if (e->op != RSP_DATAS) {
        if (c->cl == CL_S) {
          snprintf(why, n, "no %s, since the cluster holds the line in S", rsp_name(e->op));
          return 0;
        }
        if (others) {
          snprintf(why, n, "no %s, since the L1s of cores 0x%02x may hold the line",
                   rsp_name(e->op), others);
          return 0;
        }
      }
      if (e->op == RSP_GRANTX && !(c->sharers & bit)) {
        snprintf(why, n, "DataM, since core %d no longer holds the line", e->core);
        return 0;
      }
      if (e->op != RSP_GRANTX) {
        int b;
        for (b = 0; b < 2; b++) {
          if ((c->poison >> b) & 1) {
            if (!((e->poison >> b) & 1)) {
              snprintf(why, n, "beat %d poisoned, since the line is poisoned", b);
              return 0;
            }
          } else if (!((e->poison >> b) & 1)) {
            char d[160];
            if (beat_diff(&c->value.w[8 * b], &e->data[8 * b], d, sizeof d, b)) {
              snprintf(why, n, "the line's value: %s", d);
              return 0;
            }
          }
        }
      }
      return 1;
    case EV_WBACK:
      if (!(c->wback_owed & bit)) {
        snprintf(why, n, "no WbAck, since no WbData of core %d for the line was written",
                 e->core);
        return 0;
      }
      return 1;
    case EV_SNP:
      if (e->snp_op == SNP_INV) {
        if (!((c->sharers | c->recent_wb) & bit) && c->excl != e->core) {
          snprintf(why, n, "no SnpInv, since core %d cannot hold the line (sharers 0x%02x)",
                   e->core, c->sharers);
          return 0;
        }
      } else if (c->excl != e->core && !(c->recent_wb & bit)) {
        snprintf(why, n, "no SnpShared, since core %d cannot hold the line exclusive", e->core);
        return 0;
      }
      return 1;
    case EV_REQ: {
      int k, holder = -1;
      if (c->evicted || c->in_wbb) {
        snprintf(why, n, "no %s, since the line is in the write-back buffer", msg_name(e->type));
        return 0;
      }
      if (c->cl == CL_E || c->cl == CL_M || (e->type == M_GETS && c->cl == CL_S)) {
        snprintf(why, n, "no %s, since the cluster holds the line in %s", msg_name(e->type),
                 cl_name(c->cl));
        return 0;
      }
      if (e->type == M_GETS || (e->type == M_GETX && c->cl == CL_I)) return 1;

      /* an Upg decided while its core held S may leave after an Inv took the line */
      for (k = 0; k < e->nwait; k++) {
        int core = e->wait[k].core, in_s = (c->sharers >> core) & 1;
        if (e->wait[k].op == OP_RDS) continue;
        if (e->type == M_GETX && (e->wait[k].op == OP_RDX || !in_s)) return 1;
        if (e->type == M_UPG && e->wait[k].op == OP_UPG &&
            (c->cl == CL_S ? in_s : l->s_until[core] >= e->wait[k].cycle))
          return 1;
        if (e->wait[k].op == OP_UPG) holder = core;
      }
      if (e->type == M_GETX)
        snprintf(why, n, "Upg rather than GetX, since the cluster holds the line in S and core %d "
                 "with the waiting Upg still holds it (sharers 0x%02x)", holder, c->sharers);
      else if (c->cl == CL_S)
        snprintf(why, n, "GetX rather than Upg, since no core with a waiting Upg still holds the "
                 "line in S (sharers 0x%02x)", c->sharers);
      else
        snprintf(why, n, "no Upg, since the cluster holds the line in I and no core with a "
                 "waiting Upg held it in S after its request");
      return 0;
    }
    case EV_FWD_HOME:
      for (s = 0; s < MAXF && c->fwd[s].fid; s++) {
        const fslot_t *sl = &c->fwd[s];
        if (sl->status != FS_COMMIT || sl->home == 0 || !fid_matches(e, sl->fid)) continue;
        if (sl->home != e->type) {
          snprintf(why, n, "%s for the %s", msg_name(sl->home), msg_name(fwds[sl->fid].type));
          continue;
        }
        if (sl->data) {
          snprintf(why, n, "Data to the requester before the %s", msg_name(e->type));
          continue;
        }
        if (sl->data_cycle == (uint32_t)now) {
          snprintf(why, n, "Data to the requester in an earlier cycle than the %s",
                   msg_name(e->type));
          continue;
        }
        if (e->type == M_SHWB) {
          char d[160];
          if (sl->poison && !e->poison) {
            snprintf(why, n, "ShWb poisoned, since the line is poisoned");
            continue;
          }
          if (!e->poison &&
              (beat_diff(&sl->value.w[0], &e->data[0], d, sizeof d, 0) ||
               beat_diff(&sl->value.w[8], &e->data[8], d, sizeof d, 1))) {
            snprintf(why, n, "ShWb with the line's value: %s", d);
            continue;
          }
        }
        return 1;
      }
      if (!why[0])
        snprintf(why, n, "no %s, since no forward with this tag awaits it", msg_name(e->type));
      return 0;
    case EV_FWD_DATA:
      for (s = 0; s < MAXF && c->fwd[s].fid; s++) {
        const fslot_t *sl = &c->fwd[s];
        char d[160];
        if (sl->status != FS_COMMIT || !fid_matches(e, sl->fid)) continue;
        if (!sl->data) {
          snprintf(why, n, "%s and no Data for the %s", msg_name(sl->home),
                   msg_name(fwds[sl->fid].type));
          continue;
        }
        if (sl->grant != e->grant) {
          snprintf(why, n, "Data with grant %s for the %s", cl_name(sl->grant),
                   msg_name(fwds[sl->fid].type));
          continue;
        }
        if (sl->poison && !e->poison) {
          snprintf(why, n, "Data poisoned, since the line is poisoned");
          continue;
        }
        if (!e->poison && (beat_diff(&sl->value.w[0], &e->data[0], d, sizeof d, 0) ||
                           beat_diff(&sl->value.w[8], &e->data[8], d, sizeof d, 1))) {
          snprintf(why, n, "Data with the line's value: %s", d);
          continue;
        }
        return 1;
      }
      if (!why[0]) snprintf(why, n, "no Data, since no forward with this tag awaits it");
      return 0;
    case EV_PUTM: {
      char d[160];
      if (!c->evicted) {
        snprintf(why, n, "no PutM, since the line is not a dirty victim (cluster %s%s)",
                 cl_name(c->cl), c->sharers ? ", L1 copies" : "");
        return 0;
      }
      if (c->wbb_poison && !e->poison) {
        snprintf(why, n, "PutM poisoned, since the line is poisoned");
        return 0;
      }
      if (!e->poison && (beat_diff(&c->wbb_value.w[0], &e->data[0], d, sizeof d, 0) ||
                         beat_diff(&c->wbb_value.w[8], &e->data[8], d, sizeof d, 1))) {
        snprintf(why, n, "PutM with the line's value: %s", d);
        return 0;
      }
      return 1;
    }
    default:
      return 1;
  }
}

static void cfg_apply(cfg_t *c, const ev_t *e) {
  int bit = 1 << (e->core & 7), s, b;
  switch (e->kind) {
    case EV_RSP:
      c->recent_wb &= (uint8_t)~bit;
      if (e->op == RSP_DATAS) {
        c->sharers |= (uint8_t)bit;
      } else {
        c->sharers = (uint8_t)bit;
        c->excl = (int8_t)e->core;
      }
      if (e->op != RSP_GRANTX)
        for (b = 0; b < 2; b++)
          if (((e->poison >> b) & 1) && !((c->poison >> b) & 1)) c->poison |= (uint8_t)(1 << b);
      break;
    case EV_WBACK:
      c->wback_owed &= (uint8_t)~bit;
      break;
    case EV_SNP:
      c->recent_wb &= (uint8_t)~bit;
      break;
    case EV_FWD_HOME:
    case EV_FWD_DATA:
      for (s = 0; s < MAXF && c->fwd[s].fid; s++) {
        fslot_t *sl = &c->fwd[s];
        if (sl->status != FS_COMMIT || !fid_matches(e, sl->fid)) continue;
        if (e->kind == EV_FWD_HOME && sl->home != e->type) continue;
        if (e->kind == EV_FWD_DATA && (!sl->data || sl->grant != e->grant)) continue;
        if (e->kind == EV_FWD_HOME) {
          sl->home = 0;
        } else {
          sl->data = 0;
          sl->data_cycle = (uint32_t)now;
        }
        if (!sl->home && !sl->data) slot_remove(c, s);
        break;
      }
      break;
    case EV_PUTM:
      c->evicted = 0;
      c->in_wbb = 1;
      if (e->poison) c->wbb_poison = 1;
      break;
    case EV_FILL:
      c->cl = (uint8_t)e->grant;
      memcpy(c->value.w, e->data, sizeof c->value.w);
      c->poison = e->poison ? 3 : 0;
      break;
    case EV_GRANTX_IN:
      if (c->cl != CL_M) c->cl = CL_E;
      break;
    case EV_WBDATA:
      if (c->excl == e->core && (c->cl == CL_E || c->cl == CL_M) && !c->in_wbb && !c->evicted) {
        memcpy(c->value.w, e->data, sizeof c->value.w);
        c->poison = (uint8_t)e->poison;
        c->cl = CL_M;
        c->sharers &= (uint8_t)~bit;
        c->excl = -1;
        c->wback_owed |= (uint8_t)bit;
        c->recent_wb |= (uint8_t)bit;
      }
      break;
    case EV_SNPRSP:
      if (e->snp_op == SNP_INV) c->sharers &= (uint8_t)~bit;
      if (c->excl == e->core) c->excl = -1;
      if (e->op == SRSP_SNPACKDATA && c->cl != CL_I) {
        memcpy(c->value.w, e->data, sizeof c->value.w);
        c->poison = (uint8_t)e->poison;
        if (c->cl == CL_E) c->cl = CL_M;
      }
      break;
    case EV_WBACK_IN:
      c->in_wbb = 0;
      memset(&c->wbb_value, 0, sizeof c->wbb_value);
      c->wbb_poison = 0;
      break;
    case EV_FWD_NEW:
      for (s = 0; s < MAXF; s++)
        if (!c->fwd[s].fid) {
          c->fwd[s].fid = e->fid;
          c->fwd[s].status = FS_PENDING;
          break;
        }
      if (s == MAXF) stats[ST_CFG_OVERFLOW]++;
      break;
    default:
      break;
  }
}

/* an outgoing message: keep the alternatives in which it is legal */
static int line_out(line_t *l, const ev_t *e, const char *chan, const char *seen_text) {
  cfg_t keep[MAXC];
  int nkeep = 0, i, j;
  char why[384], first[384];
  note_s(l);
  closure(l);
  first[0] = 0;
  for (i = 0; i < l->ncfg; i++) {
    why[0] = 0;
    if (cfg_legal(l, &l->cfg[i], e, why, sizeof why)) {
      cfg_t c = l->cfg[i];
      int dup = 0;
      cfg_apply(&c, e);
      for (j = 0; j < nkeep; j++)
        if (memcmp(&keep[j], &c, sizeof c) == 0) dup = 1;
      if (!dup) keep[nkeep++] = c;
    } else if (!first[0]) {
      memcpy(first, why, sizeof first);
    }
  }
  if (nkeep == 0) {
    violation(chan, "line 0x%010llx: expected %s; seen %s", (unsigned long long)l->addr, first,
              seen_text);
    for (i = 0; i < l->ncfg; i++) cfg_apply(&l->cfg[i], e);
    return 0;
  }
  memcpy(l->cfg, keep, sizeof(cfg_t) * (size_t)nkeep);
  l->ncfg = nkeep;
  return 1;
}

/* an incoming message that changes the line */
static void line_in(line_t *l, const ev_t *e) {
  cfg_t old[MAXC];
  int n, i;
  note_s(l);
  closure(l);
  n = l->ncfg;
  memcpy(old, l->cfg, sizeof(cfg_t) * (size_t)n);
  l->ncfg = 0;
  for (i = 0; i < n; i++) {
    cfg_apply(&old[i], e);
    add_cfg(l, &old[i]);
  }
}

/* forward bookkeeping */
static uint32_t new_fwd(const hdr_t *h, int maybe) {
  if (nfwd + 1 >= fwd_cap) {
    fwd_cap = fwd_cap ? fwd_cap * 2 : 1024;
    fwds = (fwd_t *)realloc(fwds, sizeof(fwd_t) * fwd_cap);
  }
  nfwd++;
  memset(&fwds[nfwd], 0, sizeof(fwd_t));
  fwds[nfwd].type = (uint8_t)h->type;
  fwds[nfwd].maybe = (uint8_t)maybe;
  fwds[nfwd].src = (uint8_t)h->src;
  fwds[nfwd].seq = (uint16_t)h->seq;
  fwds[nfwd].tag = h->tag;
  fwds[nfwd].addr = h->addr;
  fwds[nfwd].cycle = now;
  return nfwd;
}

static int fwd_finished(uint32_t fid) {
  const line_t *l = find_line(fwds[fid].addr);
  int i, s;
  if (!l) return 1;
  for (i = 0; i < l->ncfg; i++)
    for (s = 0; s < MAXF && l->cfg[i].fwd[s].fid; s++)
      if (l->cfg[i].fwd[s].fid == fid) return 0;
  return 1;
}

static void advance_window(void) {
  while (seen[base_min] == 1 && seq_fid[base_min] && fwd_finished(seq_fid[base_min]) &&
         base_min != base_max) {
    seen[base_min] = 0;
    seq_fid[base_min] = 0;
    base_min++;
  }
}

/* reset */
static void clear_state(void) {
  table_free();
  free(fwds);
  fwds = NULL;
  nfwd = fwd_cap = 0;
  memset(seen, 0, sizeof seen);
  memset(seq_fid, 0, sizeof seq_fid);
  base_min = base_max = 0;
  memset(rac, 0, sizeof rac);
  memset(wbb, 0, sizeof wbb);
  memset(req, 0, sizeof req);
  memset(held, 0, sizeof held);
  memset(rsp_half, 0, sizeof rsp_half);
  memset(snp, 0, sizeof snp);
  memset(srsp_half, 0, sizeof srsp_half);
  creset_sent = creset_acked = 0;
  creset_cycle = creset_ack_cycle = creset_req_cycle = 0;
}

/* DPI entry points */
void bd_tlm_init(int reduced_build, int hdr_w, int msg_w, int dat_w) {
  reduced = reduced_build;
  sweep_cycles = reduced ? 64 : 256;
  clear_state();
  phase = PH_UNKNOWN;
  epoch_known = 0;
  if (hdr_w != HDR_W || msg_w != HDR_W + 32 || dat_w != HDR_W + 512 + 1 + 32)
    violation("model", "header widths %d/%d/%d differ from the model's %d/%d/%d", hdr_w, msg_w,
              dat_w, HDR_W, HDR_W + 32, HDR_W + 545);
}

void bd_tlm_set_expect(int on) { expect_mode = on; }
void bd_tlm_set_trace(int on) { trace = on; }
int bd_tlm_expect(void) { return expect_mode; }
int bd_tlm_violations(void) { return (int)violations; }
int bd_tlm_stat(int which) { return which >= 0 && which < ST_N ? (int)stats[which] : 0; }
int bd_tlm_epoch(void) { return epoch_known ? epoch : -1; }

const char *bd_tlm_error(void) {
  if (eq_head == eq_tail) return "";
  memcpy(errbuf, equeue[eq_head], EQ_LEN);
  eq_head = (eq_head + 1) % EQ_N;
  return errbuf;
}

void bd_tlm_report(int64_t cycle, const char *chan, const char *text) {
  now = cycle;
  violation(chan, "%s", text);
}

void bd_tlm_tick(int64_t cycle, int rst_n, int por_n, int cid) {
  now = cycle;
  cluster_id = cid & 7;
  if (!rst_n) {
    if (phase != PH_RESET) {
      clear_state();
      por_in_reset = 0;
      stats[ST_RESETS]++;
    }
    if (!por_n) por_in_reset = 1;
    phase = PH_RESET;
    return;
  }
  if (!por_n) {
    epoch = 0;
    epoch_known = 1;
  }
  if (phase == PH_RESET) {
    phase = PH_SWEEP;
    sweep = 0;
    if (por_in_reset) {
      epoch = 0;
      epoch_known = 1;
    } else if (epoch_known) {
      epoch = (epoch + 1) & 3;
    }
  }
  if (phase == PH_SWEEP && ++sweep >= sweep_cycles) phase = PH_OPEN;
}

static int gate(const char *chan, int core_req) {
  if (phase == PH_UNKNOWN) return 0;
  if (phase == PH_RESET) {
    violation(chan, "expected no transfer while rst_n is asserted; seen a transfer");
    return 0;
  }
  if (phase == PH_SWEEP && sweep < sweep_cycles - 1) {
    violation(chan, "expected no transfer during the directory sweep (cycle %d of %d); seen a "
              "transfer", sweep, sweep_cycles);
    return 0;
  }
  if (core_req && !creset_acked) {
    violation(chan, "expected no request before ClusterResetAck; seen a transfer");
    return 0;
  }
  if (core_req && !creset_req_cycle) creset_req_cycle = now;
  return 1;
}

/* core request */
void bd_tlm_core_req(int64_t cycle, int core, int op, int id, int64_t addr) {
  char chan[32];
  creq_t *r;
  now = cycle;
  snprintf(chan, sizeof chan, "core %d REQ", core);
  if (!gate(chan, 1)) return;
  stats[ST_CORE_REQ]++;
  if (trace)
    printf("tlm trace %lld: core %d REQ %s id %d line 0x%010llx\n", (long long)now, core,
           req_name(op), id, (unsigned long long)((uint64_t)addr >> 6));
  if (op == 3) {
    stats[ST_CORE_ILLEGAL]++;
    return;
  }
  r = &req[core & 7][id & 7];
  if (r->state == RQ_FREE) {
    r->state = RQ_ACTIVE;
    r->op = (uint8_t)op;
    r->addr = (uint64_t)addr >> 6;
    r->maybe = 0;
    r->cycle = cycle;
    get_line(r->addr);
    return;
  }
  /* an ID still in use is either held behind its GrantAck or dropped */
  held[core & 7][id & 7].state = RQ_ACTIVE;
  held[core & 7][id & 7].op = (uint8_t)op;
  held[core & 7][id & 7].addr = (uint64_t)addr >> 6;
  held[core & 7][id & 7].maybe = r->state != RQ_GRANTED;
  held[core & 7][id & 7].cycle = cycle;
  if (r->state != RQ_GRANTED) stats[ST_CORE_ILLEGAL]++;
  get_line((uint64_t)addr >> 6);
}

/* core response */
void bd_tlm_core_rsp(int64_t cycle, int core, int op, int id, int64_t addr, int beat,
                     const svBitVecVal *data, int poison) {
  char chan[32], seen_text[160];
  uint64_t line = (uint64_t)addr >> 6;
  half_t *h = &rsp_half[core & 7];
  creq_t *r;
  ev_t e;
  now = cycle;
  snprintf(chan, sizeof chan, "core %d RSP", core);
  if (!gate(chan, 0)) return;
  stats[ST_CORE_RSP]++;
  snprintf(seen_text, sizeof seen_text, "%s id %d line 0x%010llx beat %d", rsp_name(op), id,
           (unsigned long long)line, beat);
  if (trace) printf("tlm trace %lld: %s %s\n", (long long)now, chan, seen_text);
  if (addr & 63) violation(chan, "expected address bits [5:0] zero; seen %s with 0x%llx", rsp_name(op),
                           (unsigned long long)addr);
  if (h->active) {
    int i;
    if (beat != 1 || op != h->op || id != h->id || line != h->addr) {
      violation(chan, "expected beat 1 of %s id %d line 0x%010llx; seen %s", rsp_name(h->op),
                h->id, (unsigned long long)h->addr, seen_text);
      if (!h->orphan && req[core & 7][h->id].state == RQ_HALF) req[core & 7][h->id].state = RQ_ACTIVE;
      h->active = 0;
      if (beat != 0) return;
    } else if (h->orphan) {
      h->active = 0;
      return;
    } else {
      memset(&e, 0, sizeof e);
      e.kind = EV_RSP;
      e.core = core;
      e.op = op;
      e.poison = h->poison | ((poison & 1) << 1);
      for (i = 0; i < 8; i++) {
        e.data[i] = h->data[i];
        e.data[8 + i] = data[i];
      }
      if (e.poison) stats[ST_POISON_SEEN]++;
      h->active = 0;
      req[core & 7][id & 7].state = RQ_GRANTED;
      line_out(get_line(line), &e, chan, seen_text);
      return;
    }
  }
  if (op == RSP_WBACK) {
    if (beat != 0 || id != 0)
      violation(chan, "expected WbAck with beat 0 and id 0; seen beat %d id %d", beat, id);
    memset(&e, 0, sizeof e);
    e.kind = EV_WBACK;
    e.core = core;
    line_out(get_line(line), &e, chan, seen_text);
    return;
  }
  if (op > RSP_WBACK) {
    violation(chan, "expected a response opcode 0 to 4; seen %d", op);
    return;
  }
  if (beat != 0) {
    violation(chan, "expected beat 0 first; seen %s", seen_text);
    return;
  }
  r = &req[core & 7][id & 7];
  h->orphan = 1;
  if (r->state != RQ_ACTIVE) {
    violation(chan, "expected no response, since core %d has no request with id %d waiting; seen %s",
              core, id, seen_text);
  } else if (r->addr != line) {
    violation(chan, "expected the request's line 0x%010llx; seen %s", (unsigned long long)r->addr,
              seen_text);
  } else if ((r->op == OP_RDS && op != RSP_DATAS && op != RSP_DATAE) ||
             (r->op == OP_RDX && op != RSP_DATAM) ||
             (r->op == OP_UPG && op != RSP_DATAM && op != RSP_GRANTX)) {
    violation(chan, "expected %s for %s; seen %s", r->op == OP_RDS ? "DataS or DataE" :
              r->op == OP_RDX ? "DataM" : "GrantX or DataM", req_name(r->op), seen_text);
  } else {
    h->orphan = 0;
  }
  if (h->orphan) {
    /* the second beat of a rejected response is not reported again */
    if (op != RSP_GRANTX) {
      h->active = 1;
      h->op = (uint8_t)op;
      h->id = (uint8_t)id;
      h->addr = line;
    }
    return;
  }
  if (op == RSP_GRANTX) {
    memset(&e, 0, sizeof e);
    e.kind = EV_RSP;
    e.core = core;
    e.op = op;
    r->state = RQ_GRANTED;
    line_out(get_line(line), &e, chan, seen_text);
    return;
  }
  h->active = 1;
  h->orphan = 0;
  h->op = (uint8_t)op;
  h->id = (uint8_t)id;
  h->addr = line;
  h->poison = (uint8_t)(poison & 1);
  memcpy(h->data, data, sizeof h->data);
  r->state = RQ_HALF;
}

/* core snoop */
void bd_tlm_core_snp(int64_t cycle, int core, int op, int64_t addr, int tag) {
  char chan[32], seen_text[128];
  uint64_t line = (uint64_t)addr >> 6;
  int k, i;
  ev_t e;
  now = cycle;
  snprintf(chan, sizeof chan, "core %d SNP", core);
  if (!gate(chan, 0)) return;
  stats[ST_CORE_SNP]++;
  snprintf(seen_text, sizeof seen_text, "%s tag %d line 0x%010llx",
           op == SNP_INV ? "SnpInv" : "SnpShared", tag, (unsigned long long)line);
  if (trace) printf("tlm trace %lld: %s %s\n", (long long)now, chan, seen_text);
  if (addr & 63) violation(chan, "expected address bits [5:0] zero; seen 0x%llx", (unsigned long long)addr);
  if (snp[core & 7][tag & 127].valid)
    violation(chan, "expected no snoop with a tag still awaiting its response; seen %s", seen_text);
  for (k = 0; k < NCORE; k++)
    for (i = 0; i < NID; i++)
      if ((req[k][i].state == RQ_HALF || req[k][i].state == RQ_GRANTED) && req[k][i].addr == line)
        violation(chan, "expected no snoop while core %d id %d awaits its GrantAck for the line; seen %s",
                  k, i, seen_text);
  snp[core & 7][tag & 127].valid = 1;
  snp[core & 7][tag & 127].op = (uint8_t)op;
  snp[core & 7][tag & 127].addr = line;
  memset(&e, 0, sizeof e);
  e.kind = EV_SNP;
  e.core = core;
  e.snp_op = op;
  line_out(get_line(line), &e, chan, seen_text);
}

static void srsp_line(int core, int op, int id, int tag, uint64_t line, const uint32_t *data,
                      int poison) {
  ev_t e;
  snp_t *s;
  creq_t *r;
  memset(&e, 0, sizeof e);
  e.core = core;
  switch (op) {
    case SRSP_SNPACK:
    case SRSP_SNPACKDATA:
      s = &snp[core][tag & 127];
      if (!s->valid || s->addr != line) {
        stats[ST_CORE_ILLEGAL]++;
        return;
      }
      s->valid = 0;
      e.kind = EV_SNPRSP;
      e.op = op;
      e.snp_op = s->op;
      e.poison = poison;
      if (data) memcpy(e.data, data, sizeof e.data);
      line_in(get_line(line), &e);
      return;
    case SRSP_WBDATA:
      e.kind = EV_WBDATA;
      e.poison = poison;
      memcpy(e.data, data, sizeof e.data);
      line_in(get_line(line), &e);
      return;
    default:
      r = &req[core][id & 7];
      if (r->state != RQ_GRANTED || r->addr != line) {
        stats[ST_CORE_ILLEGAL]++;
        return;
      }
      *r = held[core][id & 7];
      memset(&held[core][id & 7], 0, sizeof(creq_t));
      return;
  }
}

/* core snoop response, write-back, GrantAck */
void bd_tlm_core_srsp(int64_t cycle, int core, int op, int id, int tag, int64_t addr, int beat,
                      const svBitVecVal *data, int poison) {
  char chan[32];
  uint64_t line = (uint64_t)addr >> 6;
  shalf_t *h = &srsp_half[core & 7];
  now = cycle;
  snprintf(chan, sizeof chan, "core %d SRSP", core);
  if (!gate(chan, 0)) return;
  stats[ST_CORE_SRSP]++;
  if (trace)
    printf("tlm trace %lld: %s op %d id %d tag %d line 0x%010llx beat %d\n", (long long)now, chan,
           op, id, tag, (unsigned long long)line, beat);
  core &= 7;
  if (op == SRSP_SNPACKDATA || op == SRSP_WBDATA) {
    if (beat == 0) {
      if (h->active) stats[ST_CORE_ILLEGAL]++;
      h->active = 1;
      h->op = (uint8_t)op;
      h->tag = (uint8_t)tag;
      h->addr = line;
      h->poison = (uint8_t)(poison & 1);
      memcpy(h->data, data, sizeof h->data);
      return;
    }
    if (!h->active) {
      stats[ST_CORE_ILLEGAL]++;
      return;
    }
    {
      uint32_t full[16];
      int i;
      for (i = 0; i < 8; i++) {
        full[i] = h->data[i];
        full[8 + i] = data[i];
      }
      h->active = 0;
      srsp_line(core, h->op, 0, h->tag, h->addr, full, h->poison | ((poison & 1) << 1));
    }
    return;
  }
  if (beat != 0) {
    stats[ST_CORE_ILLEGAL]++;
    return;
  }
  srsp_line(core, op, id, tag, line, NULL, 0);
}

/* Unblocks owed */
static void owed_remove(line_t *l) {
  rac_t *r;
  line_t **link;
  if (l->unblock < 0) return;
  r = &rac[l->unblock];
  for (link = &r->owed_head; *link && *link != l; link = &(*link)->unblock_next) {
  }
  if (*link) *link = l->unblock_next;
  if (r->owed_tail == l)
    for (r->owed_tail = NULL, link = &r->owed_head; *link; link = &(*link)->unblock_next)
      r->owed_tail = *link;
  l->unblock_next = NULL;
  l->unblock = -1;
  if (!r->owed_head && r->state == RAC_UNBLOCK) r->state = RAC_FREE;
}

/* outbound fabric */
static int own_node(void) { return cluster_id; }

void bd_tlm_fab_out(int64_t cycle, int64_t offered, int vnet, const svBitVecVal *hdr,
                    const svBitVecVal *data, int poison, int crc) {
  char chan[32], seen_text[256], tagt[96];
  hdr_t h;
  int dat = vnet == V_DAT;
  line_t *l;
  ev_t e;
  now = cycle;
  snprintf(chan, sizeof chan, "fabric %s out", vnet_name(vnet));
  if (!gate(chan, 0)) return;
  stats[ST_FAB_OUT]++;
  decode(hdr, &h);
  tag_text(tagt, sizeof tagt, h.tag);
  snprintf(seen_text, sizeof seen_text, "%s src %d dst %d line 0x%010llx tag %s", msg_name(h.type),
           h.src, h.dst, (unsigned long long)h.addr, tagt);
  if (trace)
    printf("tlm trace %lld: %s %s seq %u dst_epoch %d grant %d\n", (long long)now, chan, seen_text,
           h.seq, h.dst_epoch, h.grant);

  if ((uint32_t)crc != crc_of(hdr, data, poison, dat))
    violation(chan, "expected CRC 0x%08x; seen 0x%08x on %s", crc_of(hdr, data, poison, dat),
              (uint32_t)crc, seen_text);
  if ((vnet == V_REQ && h.type != M_GETS && h.type != M_GETX && h.type != M_UPG) ||
      (vnet == V_RSP && h.type != M_UNBLOCK && h.type != M_FWDACK && h.type != M_SHACK &&
       h.type != M_INVACK && h.type != M_NACKSD && h.type != M_CLRESET) ||
      (vnet == V_DAT && h.type != M_DATA && h.type != M_SHWB && h.type != M_PUTM)) {
    violation(chan, "expected a message of this vnet; seen %s", seen_text);
    return;
  }
  if (h.src != own_node())
    violation(chan, "expected src %d; seen %s", own_node(), seen_text);
  if (h.type == M_DATA ? h.dst != h.t_cluster || h.dst == own_node() : h.dst != HOME)
    violation(chan, "expected dst %d; seen %s", h.type == M_DATA ? h.t_cluster : HOME, seen_text);
  if (h.dirty != (h.type == M_SHWB || h.type == M_PUTM))
    violation(chan, "expected dirty %d; seen %s", h.type == M_SHWB || h.type == M_PUTM, seen_text);

  if (h.type == M_CLRESET) {
    /* a repeat is judged from the cycle its valid rose, because a resend already offered
       cannot be withdrawn when the ack arrives */
    if (creset_sent) {
      if (creset_acked && creset_ack_cycle < offered)
        violation(chan, "expected no ClusterReset after the ClusterResetAck of epoch %d (cycle "
                  "%lld); seen another offered at cycle %lld", epoch,
                  (long long)creset_ack_cycle, (long long)offered);
      else if (offered - creset_cycle < CRESET_RESEND)
        violation(chan, "expected a repeated ClusterReset no earlier than %d cycles after the "
                  "last one (cycle %lld); seen one offered after %lld cycles", CRESET_RESEND,
                  (long long)creset_cycle, (long long)(offered - creset_cycle));
      else if (h.dst_epoch != epoch)
        violation(chan, "expected the repeated ClusterReset with epoch %d; seen epoch %d", epoch,
                  h.dst_epoch);
      /* an ack that meets a waiting resend opens the ports only once the resend has gone */
      if (creset_acked && offered <= creset_ack_cycle && creset_req_cycle)
        violation("core REQ", "expected no request before the ClusterReset offered at cycle %lld, "
                  "ahead of its ClusterResetAck (cycle %lld), was transferred at cycle %lld; seen "
                  "one at cycle %lld", (long long)offered, (long long)creset_ack_cycle,
                  (long long)now, (long long)creset_req_cycle);
      creset_cycle = now;
      return;
    }
    if (epoch_known && h.dst_epoch != epoch) {
      violation(chan, "expected ClusterReset epoch %d; seen epoch %d", epoch, h.dst_epoch);
    } else if (!epoch_known) {
      epoch = h.dst_epoch;
      epoch_known = 1;
    }
    creset_sent = 1;
    creset_cycle = now;
    return;
  }
  if (!creset_sent) {
    violation(chan, "expected ClusterReset first after reset; seen %s", seen_text);
    return;
  }

  l = get_line(h.addr);
  if (l->unblock >= 0 && h.type != M_UNBLOCK)
    violation(chan, "expected Unblock for the line's grant first; seen %s", seen_text);
  memset(&e, 0, sizeof e);
  memcpy(e.data, data, sizeof e.data);
  e.poison = poison & 1;
  e.tag = h.tag;
  e.type = h.type;
  e.grant = h.grant;
  if (e.poison) stats[ST_POISON_SEEN]++;

  switch (h.type) {
    case M_GETS:
    case M_GETX:
    case M_UPG: {
      rac_t *r = &rac[h.t_entry];
      if (h.t_cluster != cluster_id || h.t_epoch != epoch)
        violation(chan, "expected tag cluster %d epoch %d; seen %s", cluster_id, epoch, seen_text);
      if (r->state == RAC_NACKED) {
        if (h.addr != r->addr || h.t_gen != r->gen || h.t_attempt != ((r->attempt + 1) & 15) ||
            (h.type != r->type && !(r->type == M_UPG && h.type == M_GETX)) ||
            (r->esc && !h.t_esc))
          violation(chan, "expected the retry of %s line 0x%010llx gen %d attempt %d; seen %s",
                    msg_name(r->type), (unsigned long long)r->addr, r->gen, (r->attempt + 1) & 15,
                    seen_text);
        r->type = (uint8_t)h.type;
        r->attempt = (uint8_t)h.t_attempt;
        r->esc = (uint8_t)h.t_esc;
        r->tag = h.tag;
        r->state = RAC_WAIT;
        return;
      }
      /* an entry that only owes Unblocks takes its next request */
      if (r->state == RAC_WAIT) {
        violation(chan, "expected no new request on RAC entry %d before the answer to its %s for "
                  "line 0x%010llx; seen %s", h.t_entry, msg_name(r->type),
                  (unsigned long long)r->addr, seen_text);
        return;
      }
      if (r->gen_known && h.t_gen != ((r->gen + 1) & 15))
        violation(chan, "expected generation %d on RAC entry %d; seen %s", (r->gen + 1) & 15,
                  h.t_entry, seen_text);
      if (h.t_attempt != 0)
        violation(chan, "expected attempt 0 on a new request; seen %s", seen_text);
      if (l->rac >= 0)
        violation(chan, "expected one request per line, RAC entry %d has one; seen %s", l->rac,
                  seen_text);
      {
        int k, i;
        e.nwait = 0;
        for (k = 0; k < NCORE; k++)
          for (i = 0; i < NID; i++) {
            const creq_t *q = &req[k][i];
            if (q->state != RQ_ACTIVE || q->addr != h.addr) continue;
            if ((h.type == M_GETS) != (q->op == OP_RDS)) continue;
            e.wait[e.nwait].core = (uint8_t)k;
            e.wait[e.nwait].op = q->op;
            e.wait[e.nwait].cycle = q->cycle;
            e.nwait++;
          }
        if (!e.nwait)
          violation(chan, "expected no %s, since no core has a %s waiting for the line; seen %s",
                    msg_name(h.type), h.type == M_GETS ? "RdS" : "RdX or Upg", seen_text);
        for (i = 0; i < NWBB; i++)
          if (wbb[i].busy && wbb[i].addr == h.addr)
            violation(chan, "expected no request while write-back buffer entry %d holds the line; "
                      "seen %s", i, seen_text);
        e.kind = EV_REQ;
        line_out(l, &e, chan, seen_text);
      }
      r->state = RAC_WAIT;
      r->type = (uint8_t)h.type;
      r->gen = (uint8_t)h.t_gen;
      r->gen_known = 1;
      r->attempt = (uint8_t)h.t_attempt;
      r->esc = (uint8_t)h.t_esc;
      r->tag = h.tag;
      r->addr = h.addr;
      l->rac = h.t_entry;
      return;
    }
    case M_UNBLOCK: {
      rac_t *r = &rac[h.t_entry];
      if (l->unblock != h.t_entry || l->unblock_tag != h.tag) {
        violation(chan, "expected no Unblock, since RAC entry %d has no grant with this tag; seen %s",
                  h.t_entry, seen_text);
        return;
      }

      /* an Unblock out of order is reported and then taken, to keep the entry in step */
      if (r->owed_head != l) {
        char first[96];
        tag_text(first, sizeof first, r->owed_head->unblock_tag);
        violation(chan, "expected the Unblock of RAC entry %d for line 0x%010llx tag %s first, "
                  "since an entry's Unblocks leave in the order of its requests; seen %s",
                  h.t_entry, (unsigned long long)r->owed_head->addr, first, seen_text);
      }
      owed_remove(l);
      if (l->rac == h.t_entry) l->rac = -1;
      return;
    }
    case M_FWDACK:
    case M_SHACK:
    case M_INVACK:
    case M_NACKSD:
    case M_SHWB:
    case M_DATA: {
      e.kind = h.type == M_DATA ? EV_FWD_DATA : EV_FWD_HOME;
      line_out(l, &e, chan, seen_text);
      advance_window();
      return;
    }
    case M_PUTM: {
      int i;
      if (h.t_cluster != cluster_id || h.t_epoch != epoch)
        violation(chan, "expected tag cluster %d epoch %d; seen %s", cluster_id, epoch, seen_text);
      if (h.t_entry >= NWBB) {
        violation(chan, "expected a write-back buffer entry below %d; seen %s", NWBB, seen_text);
        return;
      }
      if (wbb[h.t_entry].busy)
        violation(chan, "expected no PutM on write-back buffer entry %d before its WbAck; seen %s",
                  h.t_entry, seen_text);
      if (wbb[h.t_entry].gen_known && h.t_gen != ((wbb[h.t_entry].gen + 1) & 15))
        violation(chan, "expected generation %d on write-back buffer entry %d; seen %s",
                  (wbb[h.t_entry].gen + 1) & 15, h.t_entry, seen_text);
      for (i = 0; i < NWBB; i++)
        if (wbb[i].busy && wbb[i].addr == h.addr)
          violation(chan, "expected one write-back per line, entry %d has it; seen %s", i, seen_text);
      e.kind = EV_PUTM;
      line_out(l, &e, chan, seen_text);
      wbb[h.t_entry].busy = 1;
      wbb[h.t_entry].gen = (uint8_t)h.t_gen;
      wbb[h.t_entry].gen_known = 1;
      wbb[h.t_entry].addr = h.addr;
      return;
    }
    default:
      return;
  }
}

/* inbound fabric: the checks of the block, in their order; 1 if acted on */
static int type_known(int t) {
  switch (t) {
    case M_GETS: case M_GETX: case M_UPG: case M_FWDGETS: case M_FWDGETX: case M_INV:
    case M_UNBLOCK: case M_FWDACK: case M_SHACK: case M_INVACK: case M_NACKSD: case M_CLRESET:
    case M_GRANTX: case M_NACK: case M_WBACK: case M_CLRESETACK: case M_DATA: case M_SHWB:
    case M_PUTM:
      return 1;
    default:
      return 0;
  }
}

static int vnet_ok(int vnet, int t) {
  if (vnet == V_FWD) return t == M_FWDGETS || t == M_FWDGETX || t == M_INV;
  if (vnet == V_RSP) return t == M_GRANTX || t == M_NACK || t == M_WBACK || t == M_CLRESETACK;
  if (vnet == V_DAT) return t == M_DATA;
  return 0;
}

void bd_tlm_fab_in(int64_t cycle, int vnet, const svBitVecVal *hdr, const svBitVecVal *data,
                   int poison, int crc) {
  char chan[32];
  hdr_t h;
  int dat = vnet == V_DAT;
  ev_t e;
  now = cycle;
  snprintf(chan, sizeof chan, "fabric %s in", vnet_name(vnet));
  if (!gate(chan, 0)) return;
  stats[ST_FAB_IN]++;
  decode(hdr, &h);
  if (trace) {
    char tagt[96];
    tag_text(tagt, sizeof tagt, h.tag);
    printf("tlm trace %lld: %s %s src %d dst %d line 0x%010llx tag %s seq %u dst_epoch %d grant %d "
           "crc %s\n", (long long)now, chan, msg_name(h.type), h.src, h.dst,
           (unsigned long long)h.addr, tagt, h.seq, h.dst_epoch, h.grant,
           (uint32_t)crc == crc_of(hdr, data, poison, dat) ? "ok" : "bad");
  }
  stats[ST_IN_DROPPED]++;

  if ((uint32_t)crc != crc_of(hdr, data, poison, dat)) return;
  if (!type_known(h.type) || !vnet_ok(vnet, h.type)) return;
  if (h.dst != cluster_id) return;
  if (vnet == V_DAT ? h.src > HOME || h.src == cluster_id : h.src != HOME) return;
  if (!epoch_known) return;
  if (vnet == V_FWD || h.type == M_CLRESETACK) {
    if (h.dst_epoch != epoch) return;
  } else if (h.t_epoch != epoch || h.t_cluster != cluster_id) {
    return;
  }

  if (vnet == V_FWD) {
    uint16_t seq = (uint16_t)h.seq;
    uint16_t d_hi = (uint16_t)(seq - base_min), d_lo = (uint16_t)(seq - base_max);
    int maybe;
    uint32_t fid;
    if (d_hi >= 0x8000 || seen[seq] == 1) return;
    if (seen[seq] == 2 || d_hi >= SEQ_WINDOW) {
      if (seen[seq] != 2 && d_lo >= SEQ_WINDOW) return;
      maybe = 1;
    } else {
      maybe = 0;
    }
    stats[ST_IN_DROPPED]--;
    stats[maybe ? ST_FWD_MAYBE : ST_FWD_ACCEPTED]++;
    fid = new_fwd(&h, maybe);
    if (!maybe) {
      seen[seq] = 1;
      seq_fid[seq] = fid;
      while (seen[base_max] == 1) base_max++;
    } else {
      seen[seq] = 2;
    }
    memset(&e, 0, sizeof e);
    e.kind = EV_FWD_NEW;
    e.fid = fid;
    line_in(get_line(h.addr), &e);
    return;
  }

  if (h.type == M_CLRESETACK) {
    stats[ST_IN_DROPPED]--;
    if (creset_sent && !creset_acked) {
      creset_acked = 1;
      creset_ack_cycle = now;
    }
    return;
  }

  if (h.type == M_WBACK) {
    wbb_t *w;
    line_t *l;
    if (h.t_entry >= NWBB) return;
    w = &wbb[h.t_entry];
    if (!w->busy || h.t_gen != w->gen || h.addr != w->addr) return;
    stats[ST_IN_DROPPED]--;
    w->busy = 0;
    l = get_line(h.addr);
    memset(&e, 0, sizeof e);
    e.kind = EV_WBACK_IN;
    line_in(l, &e);
    return;
  }

  {
    rac_t *r = &rac[h.t_entry];
    line_t *l;
    if (r->state != RAC_WAIT) return;
    if (h.t_gen != r->gen || h.t_attempt != r->attempt) return;
    if (h.addr != r->addr) return;
    if (h.type == M_GRANTX && r->type != M_UPG) return;
    if (h.type == M_DATA && (h.grant == G_NONE || (h.grant == G_S && r->type != M_GETS) ||
                             (h.grant == G_M && r->type == M_GETS)))
      return;
    stats[ST_IN_DROPPED]--;
    if (h.type == M_NACK) {
      r->state = RAC_NACKED;
      return;
    }
    stats[ST_FILLS]++;
    l = get_line(h.addr);
    owed_remove(l);
    r->state = RAC_UNBLOCK;
    l->unblock = h.t_entry;
    l->unblock_tag = r->tag;
    if (r->owed_tail)
      r->owed_tail->unblock_next = l;
    else
      r->owed_head = l;
    r->owed_tail = l;
    memset(&e, 0, sizeof e);
    if (h.type == M_DATA) {
      e.kind = EV_FILL;
      e.grant = h.grant;
      e.poison = poison & 1;
      memcpy(e.data, data, sizeof e.data);
    } else {
      e.kind = EV_GRANTX_IN;
    }
    line_in(l, &e);
  }
}

/* end of test */
void bd_tlm_summary(void) {
  int k, i, requests = 0, entries = 0, buffers = 0, forwards = 0;
  uint32_t f;
  for (k = 0; k < NCORE; k++)
    for (i = 0; i < NID; i++) requests += req[k][i].state != RQ_FREE;
  for (i = 0; i < NRAC; i++) entries += rac[i].state != RAC_FREE;
  for (i = 0; i < NWBB; i++) buffers += wbb[i].busy;
  for (f = 1; f <= nfwd; f++) forwards += !fwds[f].maybe && !fwd_finished(f);
  printf("tlm: open at the end: %d core requests, %d RAC entries, %d write-back buffer entries, "
         "%d forwards\n", requests, entries, buffers, forwards);
  for (k = 0, i = 0; k < NCORE * NID && i < 16; k++) {
    const creq_t *q = &req[k / NID][k % NID];
    const line_t *l;
    static const char *states[] = {"free", "waiting", "half sent", "awaiting GrantAck"};
    static const char *rac_states[] = {"free", "at the home", "Nacked", "awaiting Unblock"};
    int c;
    if (q->state == RQ_FREE) continue;
    i++;
    l = find_line(q->addr);
    printf("tlm:   core %d id %d %s line 0x%010llx since cycle %lld, %s", k / NID, k % NID,
           req_name(q->op), (unsigned long long)q->addr, (long long)q->cycle, states[q->state]);
    if (l) {
      printf("; line RAC %d", l->rac);
      if (l->unblock >= 0)
        printf(" (awaiting Unblock)");
      else if (l->rac >= 0)
        printf(" (%s)", rac_states[rac[l->rac].state]);
      for (c = 0; c < l->ncfg; c++)
        printf("; cluster %s sharers 0x%02x owner %d%s%s", cl_name(l->cfg[c].cl),
               l->cfg[c].sharers, l->cfg[c].excl, l->cfg[c].evicted ? " victim" : "",
               l->cfg[c].in_wbb ? " in buffer" : "");
    }
    printf("\n");
  }
  for (f = 1, i = 0; f <= nfwd && i < 16; f++) {
    const line_t *l;
    int c, pending = 0, committed = 0, sl;
    if (fwds[f].maybe || fwd_finished(f)) continue;
    i++;
    l = find_line(fwds[f].addr);
    for (c = 0; l && c < l->ncfg; c++)
      for (sl = 0; sl < MAXF; sl++)
        if (l->cfg[c].fwd[sl].fid == f) {
          pending += l->cfg[c].fwd[sl].status == FS_PENDING;
          committed += l->cfg[c].fwd[sl].status == FS_COMMIT;
        }
    printf("tlm:   %s seq %u line 0x%010llx since cycle %lld, waiting in %d and in effect with "
           "answers owed in %d of %d line states", msg_name(fwds[f].type), fwds[f].seq,
           (unsigned long long)fwds[f].addr, (long long)fwds[f].cycle, pending, committed,
           l ? l->ncfg : 0);
    for (c = 0; l && c < l->ncfg; c++)
      printf("; cluster %s sharers 0x%02x owner %d", cl_name(l->cfg[c].cl), l->cfg[c].sharers,
             l->cfg[c].excl);
    printf("\n");
  }
  printf("tlm: %ld violations; core REQ %ld RSP %ld SNP %ld SRSP %ld; fabric out %ld in %ld "
         "(dropped %ld, forwards %ld, uncertain forwards %ld, fills %ld); core messages dropped "
         "%ld; poisoned beats or lines %ld; most alternatives per line %ld; overflow %ld\n",
         violations, stats[ST_CORE_REQ], stats[ST_CORE_RSP], stats[ST_CORE_SNP],
         stats[ST_CORE_SRSP], stats[ST_FAB_OUT], stats[ST_FAB_IN], stats[ST_IN_DROPPED],
         stats[ST_FWD_ACCEPTED], stats[ST_FWD_MAYBE], stats[ST_FILLS], stats[ST_CORE_ILLEGAL],
         stats[ST_POISON_SEEN], stats[ST_MAX_CFG], stats[ST_CFG_OVERFLOW]);
}

#ifdef __cplusplus
}
#endif
