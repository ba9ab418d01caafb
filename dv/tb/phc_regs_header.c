#include <stddef.h>
#include <stdint.h>

#include "../../sw/phc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  unsigned offset;
} phc_hdr_reg_t;

typedef struct {
  const char *reg;
  const char *name;
  int shift;
  unsigned mask;
  int has_reset;
  unsigned reset;
} phc_hdr_field_t;

typedef struct {
  const char *name;
  unsigned index;
  unsigned width;
} phc_hdr_tbl_t;

#define PHC_HDR_REG(name) {#name, PHC_R_##name}
#define PHC_HDR_FIELD(reg, name) \
  {#reg, #name, (int)PHC_##reg##_##name##_SHIFT, PHC_##reg##_##name##_MASK, 0, 0u}
#define PHC_HDR_FIELD_RST(reg, name, rst) \
  {#reg, #name, (int)PHC_##reg##_##name##_SHIFT, PHC_##reg##_##name##_MASK, 1, PHC_CFG_RST_##rst}
#define PHC_HDR_MASK_ONLY(reg, name, mask) {#reg, #name, -1, mask, 0, 0u}
#define PHC_HDR_TBL(name) {#name, PHC_TF_##name, PHC_T_##name##_W}

static const phc_hdr_reg_t phc_hdr_regs[] = {
    PHC_HDR_REG(ID),       PHC_HDR_REG(CTRL),     PHC_HDR_REG(STATUS),   PHC_HDR_REG(ERR),
    PHC_HDR_REG(DEBT),     PHC_HDR_REG(MAP),      PHC_HDR_REG(HASH_PC),  PHC_HDR_REG(HASH_BG0),
    PHC_HDR_REG(HASH_BG1), PHC_HDR_REG(HASH_BA0), PHC_HDR_REG(HASH_BA1), PHC_HDR_REG(REF_CTRL),
    PHC_HDR_REG(REF_CONT), PHC_HDR_REG(SCH_WM),   PHC_HDR_REG(SCH_AGE),  PHC_HDR_REG(PD),
    PHC_HDR_REG(INIT),     PHC_HDR_REG(CNT_CTRL),
};

/* the hash registers share one mask macro, and ERR and CNT_CTRL have masks only */
static const phc_hdr_field_t phc_hdr_fields[] = {
    PHC_HDR_FIELD(CTRL, POINT),
    PHC_HDR_FIELD(CTRL, START),
    PHC_HDR_FIELD(STATUS, POINT),
    PHC_HDR_FIELD(STATUS, INIT_DONE),
    PHC_HDR_FIELD(STATUS, SWITCH_BUSY),
    PHC_HDR_FIELD(STATUS, PD),
    PHC_HDR_FIELD(STATUS, SR),
    PHC_HDR_FIELD(STATUS, TEMP_HOT),
    PHC_HDR_FIELD(STATUS, STATE),
    PHC_HDR_MASK_ONLY(ERR, ORPHAN_PC0, PHC_ERR_ORPHAN_PC0_MASK),
    PHC_HDR_MASK_ONLY(ERR, ORPHAN_PC1, PHC_ERR_ORPHAN_PC1_MASK),
    PHC_HDR_MASK_ONLY(ERR, DECERR, PHC_ERR_DECERR_MASK),
    PHC_HDR_MASK_ONLY(ERR, PSLVERR, PHC_ERR_PSLVERR_MASK),
    PHC_HDR_FIELD(DEBT, PC0),
    PHC_HDR_FIELD(DEBT, PC1),
    PHC_HDR_FIELD_RST(MAP, MODE, MAP_MODE),
    PHC_HDR_MASK_ONLY(HASH_PC, MASK, PHC_HASH_MASK),
    PHC_HDR_MASK_ONLY(HASH_BG0, MASK, PHC_HASH_MASK),
    PHC_HDR_MASK_ONLY(HASH_BG1, MASK, PHC_HASH_MASK),
    PHC_HDR_MASK_ONLY(HASH_BA0, MASK, PHC_HASH_MASK),
    PHC_HDR_MASK_ONLY(HASH_BA1, MASK, PHC_HASH_MASK),
    PHC_HDR_FIELD_RST(REF_CTRL, MODE, REF_MODE),
    PHC_HDR_FIELD_RST(REF_CTRL, ORDER, REF_ORDER),
    PHC_HDR_FIELD_RST(REF_CTRL, POST, REF_POST),
    PHC_HDR_FIELD_RST(REF_CTRL, PULL, REF_PULL),
    PHC_HDR_FIELD_RST(REF_CTRL, CONT_EN, CONT_EN),
    PHC_HDR_FIELD_RST(REF_CONT, ON, CONT_ON),
    PHC_HDR_FIELD_RST(REF_CONT, OFF, CONT_OFF),
    PHC_HDR_FIELD_RST(SCH_WM, HIGH, WM_HIGH),
    PHC_HDR_FIELD_RST(SCH_WM, LOW, WM_LOW),
    PHC_HDR_FIELD_RST(SCH_WM, MIN_BATCH, MIN_BATCH),
    PHC_HDR_FIELD_RST(SCH_AGE, CAP, AGE_CAP),
    PHC_HDR_FIELD_RST(PD, EN, PD_EN),
    PHC_HDR_FIELD_RST(PD, IDLE, PD_IDLE),
    PHC_HDR_FIELD_RST(INIT, RESET_HOLD, RESET_HOLD),
    PHC_HDR_MASK_ONLY(CNT_CTRL, CLEAR, PHC_CNT_CTRL_CLEAR_MASK),
};

static const phc_hdr_tbl_t phc_hdr_tbl[] = {
    PHC_HDR_TBL(RL),     PHC_HDR_TBL(WL),      PHC_HDR_TBL(RCDRD),  PHC_HDR_TBL(RCDWR),
    PHC_HDR_TBL(RP),     PHC_HDR_TBL(RAS),     PHC_HDR_TBL(RC),     PHC_HDR_TBL(RTP),
    PHC_HDR_TBL(WR),     PHC_HDR_TBL(RRDS),    PHC_HDR_TBL(RRDL),   PHC_HDR_TBL(FAW),
    PHC_HDR_TBL(CCDS),   PHC_HDR_TBL(CCDL),    PHC_HDR_TBL(WTRS),   PHC_HDR_TBL(WTRL),
    PHC_HDR_TBL(RTW),    PHC_HDR_TBL(RFCAB),   PHC_HDR_TBL(RFCPB),  PHC_HDR_TBL(RREFD),
    PHC_HDR_TBL(MRD),    PHC_HDR_TBL(XP),      PHC_HDR_TBL(XS),     PHC_HDR_TBL(CKESR),
    PHC_HDR_TBL(PD),     PHC_HDR_TBL(REFIAB),  PHC_HDR_TBL(REFIPB), PHC_HDR_TBL(REFWAIT),
    {"MR0", PHC_TF_MR0, PHC_MR_VAL_W},
};

static const unsigned phc_hdr_tbl_rst[3][PHC_TBL_RST_FIELDS] = {
    PHC_TBL_RST_P0,
    PHC_TBL_RST_P1,
    PHC_TBL_RST_P2,
};

static const unsigned phc_hdr_cnt[] = {
    PHC_R_CNT_REFAB, PHC_R_CNT_REFPB, PHC_R_CNT_FORCE, PHC_R_CNT_PULLIN, PHC_R_CNT_CONT,
};

#define PHC_HDR_COUNT(array) ((int)(sizeof(array) / sizeof((array)[0])))

static int phc_hdr_lowest_bit(unsigned mask) {
  int bit = 0;
  if (mask == 0u) return -1;
  while (((mask >> bit) & 1u) == 0u) bit++;
  return bit;
}

/* registers */
int phc_hdr_reg_count(void) { return PHC_HDR_COUNT(phc_hdr_regs); }

const char *phc_hdr_reg_name(int index) {
  return (index >= 0 && index < phc_hdr_reg_count()) ? phc_hdr_regs[index].name : "";
}

int phc_hdr_reg_offset(int index) {
  return (index >= 0 && index < phc_hdr_reg_count()) ? (int)phc_hdr_regs[index].offset : -1;
}

int phc_hdr_offset_of(const char *name) {
  int index;
  for (index = 0; index < phc_hdr_reg_count(); index++) {
    const char *a = phc_hdr_regs[index].name;
    const char *b = name;
    while (*a != '\0' && *a == *b) {
      a++;
      b++;
    }
    if (*a == '\0' && *b == '\0') return (int)phc_hdr_regs[index].offset;
  }
  return -1;
}

unsigned phc_hdr_id_value(void) { return PHC_ID_VALUE; }

/* fields; the shift is the header's own macro, or the lowest mask bit where it has none */
int phc_hdr_field_count(void) { return PHC_HDR_COUNT(phc_hdr_fields); }

const char *phc_hdr_field_reg(int index) {
  return (index >= 0 && index < phc_hdr_field_count()) ? phc_hdr_fields[index].reg : "";
}

const char *phc_hdr_field_name(int index) {
  return (index >= 0 && index < phc_hdr_field_count()) ? phc_hdr_fields[index].name : "";
}

int phc_hdr_field_shift(int index) {
  if (index < 0 || index >= phc_hdr_field_count()) return -1;
  if (phc_hdr_fields[index].shift >= 0) return phc_hdr_fields[index].shift;
  return phc_hdr_lowest_bit(phc_hdr_fields[index].mask);
}

unsigned phc_hdr_field_mask(int index) {
  return (index >= 0 && index < phc_hdr_field_count()) ? phc_hdr_fields[index].mask : 0u;
}

int phc_hdr_field_has_reset(int index) {
  return (index >= 0 && index < phc_hdr_field_count()) ? phc_hdr_fields[index].has_reset : 0;
}

unsigned phc_hdr_field_reset(int index) {
  return (index >= 0 && index < phc_hdr_field_count()) ? phc_hdr_fields[index].reset : 0u;
}

/* timing tables */
int phc_hdr_tbl_offset(int point, int field) {
  return (int)PHC_R_TBL((unsigned)point, (unsigned)field);
}

int phc_hdr_tbl_words(void) { return (int)PHC_R_TBL_WORDS; }

int phc_hdr_tbl_count(void) { return PHC_HDR_COUNT(phc_hdr_tbl); }

const char *phc_hdr_tbl_name(int index) {
  return (index >= 0 && index < phc_hdr_tbl_count()) ? phc_hdr_tbl[index].name : "";
}

int phc_hdr_tbl_index(int index) {
  return (index >= 0 && index < phc_hdr_tbl_count()) ? (int)phc_hdr_tbl[index].index : -1;
}

int phc_hdr_tbl_mr_index(int number) { return (int)PHC_TF_MR((unsigned)number); }

/* width of table word `field`; every mode-register word has the MR value width */
int phc_hdr_tbl_width(int field) {
  int index;
  if (field >= (int)PHC_TF_MR0 && field < (int)PHC_R_TBL_WORDS) return (int)PHC_MR_VAL_W;
  for (index = 0; index < phc_hdr_tbl_count(); index++)
    if ((int)phc_hdr_tbl[index].index == field) return (int)phc_hdr_tbl[index].width;
  return -1;
}

int phc_hdr_tbl_reset_fields(void) { return (int)PHC_TBL_RST_FIELDS; }

/* mode-register words reset to zero, as the header states */
unsigned phc_hdr_tbl_reset(int point, int field) {
  if (point < 0 || point > 2 || field < 0) return 0xFFFFFFFFu;
  if (field < (int)PHC_TBL_RST_FIELDS) return phc_hdr_tbl_rst[point][field];
  return 0u;
}

/* refresh counters */
int phc_hdr_cnt_count(void) { return PHC_HDR_COUNT(phc_hdr_cnt); }

int phc_hdr_cnt_offset(int pc, int counter) {
  if (counter < 0 || counter >= phc_hdr_cnt_count()) return -1;
  return (int)PHC_R_CNT((unsigned)pc, phc_hdr_cnt[counter]);
}

int phc_hdr_ref_mode(int index) {
  switch (index) {
    case 0: return (int)PHC_REF_OFF;
    case 1: return (int)PHC_REF_ALL_BANK;
    case 2: return (int)PHC_REF_PER_BANK;
    default: return -1;
  }
}

#ifdef __cplusplus
}
#endif
