/* Hacksaw-FTL transaction-level reference model, called from the testbench over DPI-C */
#ifndef HSW_REF_H
#define HSW_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Host opcodes and completion status, as in hsw_pkg */
enum { REF_OP_READ = 0, REF_OP_WRITE = 1, REF_OP_TRIM = 2, REF_OP_FLUSH = 3 };
enum {
  REF_ST_OK = 0,
  REF_ST_UNMAPPED = 1,
  REF_ST_BUFFER_HIT = 2,
  REF_ST_UNCORRECTABLE = 3,
  REF_ST_INVALID = 4
};

/* Map and command checks. Each call returns 0 when the observation is allowed; otherwise
   it returns 1 and ref_message() describes the mismatch. */
void ref_reset(uint32_t lba_count);
void ref_cmd_send(uint32_t id, int op, int fua, uint32_t lba, uint32_t count, uint64_t tag);
int ref_cmd_done(uint32_t id, int status);
int ref_read_data(uint32_t id, uint64_t tag);
uint64_t ref_read_expect(uint32_t id);
int ref_read_expect_mapped(uint32_t id);
int ref_buf_release(uint64_t tag);
const char *ref_message(void);

/* Flash contents as seen at the flash-op ports */
int ref_unit_programmed(uint64_t tag, uint32_t lba, uint32_t ppa);
void ref_host_program_failed(void);
int ref_unit_erased(uint64_t tag, uint32_t lba, uint32_t ppa);
int ref_tag_programmed(uint64_t tag);
void ref_uncorrectable(uint32_t lba);
void ref_trim_journaled(uint32_t lba, uint32_t count);

/* End-of-test physical uniqueness */
void ref_readback_reset(void);
int ref_readback_ppa(uint32_t lba, uint32_t ppa);
uint32_t ref_lba_count(void);
uint64_t ref_current_tag(uint32_t lba, int *mapped);
int ref_current_mapped(uint32_t lba);
uint64_t ref_current_value(uint32_t lba);
uint32_t ref_pending(uint32_t lba);

/* Power loss: the versions a rebuild may return, checked at the first read of each LBA after the cut */
uint32_t ref_power_cut(void);
int ref_cut_pending(void);
uint32_t ref_cut_versions(uint32_t lba);
uint32_t ref_cut_finish(void);

/* GC, placement and durability model for write amplification */
void wa_init(uint32_t channels, uint32_t dies_per_channel, uint32_t blocks, uint32_t pages,
             uint32_t lba_count, uint32_t start_on, uint32_t start_off, int cold_en);
void wa_set_bad(uint32_t sb, uint32_t die, uint32_t plane);
uint32_t wa_sb_capacity(uint32_t sb);
uint64_t wa_raw_units(void);
void wa_victim_policy(int cost_benefit);
void wa_host_write(uint32_t lba);
void wa_trim(uint32_t lba, uint32_t count);
void wa_flush(void);
void wa_fua(void);
void wa_ckpt_request(void);
void wa_rebuild_done(void);
void wa_durability(uint32_t ckpt_interval, int periodic, uint32_t journal_units);
void wa_mark(void);
uint64_t wa_host_units(void);
uint64_t wa_gc_units(void);
uint32_t wa_free_min(void);

/* Programmed units and events since wa_mark, by kind (the testbench keeps the same numbering) */
enum {
  WA_N_HOST = 0,
  WA_N_GC = 1,
  WA_N_COLD = 2,
  WA_N_PAD_HOST = 3,
  WA_N_PAD_GC = 4,
  WA_N_PAD_COLD = 5,
  WA_N_PAD_JOURNAL = 6,
  WA_N_PAD_CKPT = 7,
  WA_N_FOOTER = 8,
  WA_N_FOOTER_PAD = 9,
  WA_N_JOURNAL = 10,
  WA_N_CKPT_MAP = 11,
  WA_N_CKPT_SBT = 12,
  WA_N_CKPT_BBT = 13,
  WA_N_CKPT_RECORD = 14,
  WA_N_ANCHOR = 15,
  WA_N_CKPT_FORMAT = 16,
  WA_N_CKPT_INTERVAL = 17,
  WA_N_CKPT_REQUEST = 18,
  WA_N_CKPT_REBUILD = 19,
  WA_N_CKPT_SYS_BOUND = 20,
  WA_N_VICTIMS = 21,
  WA_N_COUNTS = 22
};
uint64_t wa_count(int kind);

/* Watermark policy registers (WM_RAW_UNITS .. WM_METER, WM_RESERVE and the WM_START and WM_URGENT floors) */
void wa_policy(uint32_t raw_units, uint32_t raw_recip, uint32_t span, uint32_t gain, uint32_t meter,
               uint32_t reserve, uint32_t start_floor, uint32_t urgent_floor);
uint32_t wa_start_on(void);
double wa_mean_victim_valid(void);
double wa_mean_free(void);
uint32_t wa_start_off(void);

#ifdef __cplusplus
}
#endif

#endif
