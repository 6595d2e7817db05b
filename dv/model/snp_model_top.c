/* Job-level model */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "snp_model.h"
#include "snp_model_chest.h"
#include "snp_model_int.h"
#include "snp_model_search.h"
#include "snp_model_track_top.h"

#define QUEUE_DEPTH 8
#define BANKS 2
#define JOBS 8
#define SLOT_JOBS 4
#define EVENT_DEPTH 8
#define HISTORY 2048
#define HISTORY_MASK (HISTORY - 1)
#define PENDING_WRITES 64
#define BOUNDARY_LOG 4096
#define SYMBOL_BEATS (SNP_MODEL_SC * 2)
#define COMPACT_AT 65536

/* Register addresses */
#define REG_ID 0x000
#define REG_VERSION 0x004
#define REG_CTRL 0x008
#define REG_STATUS 0x00C
#define REG_IRQ_STATUS 0x010
#define REG_IRQ_MASK 0x014
#define REG_QUEUE_STATUS 0x018
#define REG_EVENT 0x01C
#define REG_DESC0 0x020
#define REG_DESC5 0x034
#define REG_PUSH 0x038
#define REG_COUNT_LO 0x040
#define REG_COUNT_HI 0x044
#define REG_ORIGIN_LO 0x048
#define REG_ORIGIN_HI 0x04C
#define REG_TIMING 0x050
#define REG_WINDOW 0x054
#define REG_NCO_INC 0x058
#define REG_CARRIER_INC 0x05C
#define REG_CELL 0x060
#define REG_FE_CFG 0x064
#define REG_AGC_CFG 0x068
#define REG_AGC_LIMITS 0x06C
#define REG_AGC_STATUS 0x070
#define REG_WAKE_LEAD 0x074
#define REG_DEADLINE 0x078
#define REG_CHEST_CFG 0x07C
#define REG_EQ_CFG 0x080
#define REG_GATE_CFG 0x084
#define REG_SEARCH_CFG 0x088
#define REG_SEARCH_PERIOD 0x08C
#define REG_SEARCH_STATUS 0x090
#define REG_MEAS_STATUS 0x0A4
#define REG_MEAS0 0x0A8
#define REG_MEAS3 0x0B4
#define REG_DRX_CFG 0x0B8
#define REG_DRX_SLEEP 0x0BC
#define REG_DRX_LEAD0 0x0C0
#define REG_DRX_LEAD1 0x0C4
#define REG_DRX_STATUS 0x0C8
#define REG_DRX_SLEPT 0x0CC
#define DRX_LOG 64

/* SSB jobs are modelled; the hold stays for a build without them */
#define SSB_JOBS_BUILT 1
#define CANDIDATES 4
#define SYMBOL_LOG 32

#define SEARCH_CFG_RESET 0x00040030
#define SEARCH_PERIOD_RESET 153600

/* First window sample of a take in the commit period, after the commit sample */
#define SEARCH_HOLD_LEAD 64
#define GAIN_DRIVE_LEAD 256
#define SEARCH_BURST_SPAN (548 * 3 + 511)
#define SEARCH_BURST_GAP 2048
#define SEARCH_SYMBOL_SPACING 548
#define SEARCH_PSS_SYM 2
#define SNP_SSB_SYMBOLS_MODEL 4
#define SNP_MODEL_NCO_CFO_SHIFT 11
#define MEAS_DEPTH 32
#define JOB_SEARCH 0
#define JOB_SSB 1

/* STATUS and IRQ_STATUS bits */
#define ST_PUSH_FULL 0x001
#define ST_PUSH_MALFORMED 0x002
#define ST_PUSH_ORDER 0x004
#define ST_JOB_LATE 0x008
#define ST_JOB_NO_BANK 0x010
#define ST_FFT_OVERRUN 0x020
#define ST_MEAS_MISSING 0x080
#define ST_MEAS_OVERFLOW 0x100
#define ST_EVENT_OVERFLOW 0x200
#define IRQ_JOB_DONE 0x1
#define IRQ_JOB_REJECT 0x2
#define IRQ_OVERRUN 0x4
#define IRQ_MEAS 0x8

#define EVENT_DONE 0
#define EVENT_DONE_FLAGGED 1
#define EVENT_LATE 2
#define EVENT_NO_BANK 3

/* Shadow registers, index into the pending and active copies */
enum shadow_index {
    SH_TIMING,
    SH_WINDOW,
    SH_NCO_INC,
    SH_CELL,
    SH_FE_CFG,
    SH_AGC_CFG,
    SH_AGC_LIMITS,
    SH_CHEST_CFG,
    SH_EQ_CFG,
    SH_COUNT
};

struct queued_job {
    int words[6];
    struct snp_desc desc;
};

struct top_job {
    int live;
    long long uid;
    int words[6];
    struct snp_desc desc;
    int bank;
    int late;
    int cell;
    int chest_cfg;
    int eq_cfg;
    int symbols;
    int last_beat_sym;
    int next_sym;
    int produced;
    long long item_seq[SNP_MODEL_SYMBOLS];
    int item_count[SNP_MODEL_SYMBOLS];
    int flagged;
    int record_done;
    int beats_done;
};

struct top_slot {
    int live;
    long long uid;
    long long t;
    long long start;
    long long deadline;
    int started;
    int adv;
    int ramp[SNP_MODEL_SYMBOLS];
    int need;
    int written;
    int overrun;
    int version;
    int jobs[SLOT_JOBS];
    long long job_uid[SLOT_JOBS];
    struct snp_desc job_desc[SLOT_JOBS];
    int job_count;
    int next_sym;
    int next_job;
};

struct top_beat {
    struct snp_eq_output out;
    int job;
    int consumed;
};

struct deferred_window {
    int used;
    int bank;
    long long slot;
    int sym;
    int gain;
    int shift0;
    int shift1;
    long long last;
};

struct pending_write {
    long long count;
    int addr;
    int data;
};

struct search_take {
    int gen;
    int root;
    int cfo;
    long long pss_first;
    int adv;
    int nco;
};

struct search_candidate {
    int had;
    int pending;
    int held;
    struct search_take next;
    struct search_take burst;
    int written;
    int served;
    int served_gen;
    struct snp_model_grid_store grid;
    short metrics[SNP_SSS_HYPOTHESES];
    struct snp_sss_phase phase;
    int record[4];
    struct snp_sss_lead_input lead;
};

struct search_state {
    int live;
    int tag;
    int irq;
    int bank;
    long long start;
    long long period;
    int last;
    int margin;
    int burst;
    long long next_burst;
    long long hold_until;
    int periods_done;
    struct search_candidate cand[CANDIDATES];
};

static struct search_state search;

struct top_state {
    long long count;
    long long uid;

    /* Registers */
    int enable;
    long long origin;
    int pending[SH_COUNT];
    int active[SH_COUNT];
    int carrier_inc;
    int irq_mask;
    int wake_lead;
    int deadline;
    int gate_cfg;
    int status;
    int irq_status;
    int staging[6];
    unsigned count_hi_copy;

    /* Timing reference */
    int have_boundary;
    int restart_due;
    long long next_nominal;
    long long next_boundary;
    long long slot_start;
    int slot_adv;
    int in_slot;
    long long boundary_log[BOUNDARY_LOG];
    long long boundary_count;
    int boundary_adv[BOUNDARY_LOG];
    long long tick_slot[SNP_MODEL_SYMBOLS];

    /* Front end */
    int gain;
    int level;
    int history[HISTORY][4];

    /* Queue and push checks */
    struct queued_job queue[QUEUE_DEPTH];
    int queued;
    int have_last_t;
    long long last_t;
    int group_types;
    int group_mask[4];
    long long rejected_t;
    int have_rejected_t;

    /* Slots and jobs */
    struct top_slot slots[BANKS];
    struct top_job jobs[JOBS];
    struct snp_model_grid_store banks[BANKS];

    /* Beats */
    struct top_beat *beats;
    long long beat_base;
    long long beat_end;
    long long beat_capacity;
    long long first_open;
    long long tag_cursor[16];
    int open_packet[16];
    int closing;
    int reset_valid;
    long long reset_count;
    long long reset_first;
    long long reset_end;
    long long takes;
    long long reset_takes;
    int last_taken_valid;
    struct snp_eq_output last_taken;

    /* Events */
    int events[EVENT_DEPTH];
    int event_count;

    /* Windows still incomplete at their symbol record */
    struct deferred_window deferred[BANKS * SNP_MODEL_SYMBOLS];

    /* Writes with a later time */
    struct pending_write writes[PENDING_WRITES];
    int write_count;

    /* Symbol records of the front end, for the search windows */
    long long tick_start[SNP_MODEL_SYMBOLS];
    int tick_len[SNP_MODEL_SYMBOLS];
    long long record_start[SYMBOL_LOG];
    long long record_end[SYMBOL_LOG];
    int record_gain[SYMBOL_LOG];
    int record_shift[SYMBOL_LOG][2];
    int record_count;
    int nco_history[HISTORY];
    int nco_applied;
    int nco_frozen;

    /* Samples that snp_fe did not take, and reads of them by a window or a search */
    unsigned char untaken[HISTORY];
    long long untaken_count;
    long long untaken_reads;
    int last_boundary;

    /* Search registers, measurement FIFO and the missing search engine */
    int search_cfg;
    int search_period;
    int meas[MEAS_DEPTH][4];
    int meas_count;
    int meas_dropped;
    int search_missing;

    /* DRX sleep */
    int drx_enable;
    int drx_sleep_lead;
    int drx_lead0;
    int drx_lead1;
    int asleep;
    long long slept;
    long long sleep_fall[DRX_LOG];
    long long sleep_wake[DRX_LOG];
    int sleep_cause[DRX_LOG];
    int sleeps;
    int work_idle;

    /* Chest store contents */
    int loaded_bank;
    long long loaded_slot;
    int loaded_version;
    long long chest_job;
    long long chest_slot;
    int chest_version;
};

static struct top_state top;
static int top_ready;
static int grid_saturated;

static void process_time(void);
static int search_nco_hold(long long index);
static void produce(void);
static int take_beat(long long seq, int *beat);

/* Beat store */
static struct top_beat *beat_at(long long seq)
{
    return &top.beats[seq - top.beat_base];
}

static int beat_append(const struct snp_eq_output *out, int job)
{
    struct top_beat *slot;

    if (top.beat_end - top.beat_base >= top.beat_capacity) {
        long long capacity = top.beat_capacity ? 2 * top.beat_capacity : 16384;
        struct top_beat *grown =
            (struct top_beat *)realloc(top.beats, (size_t)capacity * sizeof(*grown));

        if (!grown)
            return SNP_MODEL_E_STATE;
        top.beats = grown;
        top.beat_capacity = capacity;
    }
    slot = beat_at(top.beat_end++);
    slot->out = *out;
    slot->job = job;
    slot->consumed = 0;
    return SNP_MODEL_OK;
}

/* Drop the taken prefix of the store */
static void beat_compact(void)
{
    long long drop = top.first_open - top.beat_base;

    if (drop < COMPACT_AT)
        return;
    memmove(top.beats, top.beats + drop,
            (size_t)(top.beat_end - top.first_open) * sizeof(*top.beats));
    top.beat_base = top.first_open;
}

static void advance_first_open(void)
{
    while (top.first_open < top.beat_end && beat_at(top.first_open)->consumed)
        top.first_open++;
}

/* Events and status */
static void add_event(int code, int tag)
{
    if (top.event_count == EVENT_DEPTH) {
        top.status |= ST_EVENT_OVERFLOW;
        return;
    }
    top.events[top.event_count++] = (int)(0x80000000u | ((unsigned)code << 24) | (unsigned)tag);
}

static int pop_event(int *record)
{
    if (top.event_count == 0)
        return SNP_MODEL_E_EMPTY;
    *record = top.events[0];
    memmove(top.events, top.events + 1, (size_t)(top.event_count - 1) * sizeof(int));
    top.event_count--;
    return SNP_MODEL_OK;
}

/* Measurement FIFO */
static void add_meas(const int *record)
{
    top.irq_status |= IRQ_MEAS;
    if (top.meas_count == MEAS_DEPTH) {
        top.status |= ST_MEAS_OVERFLOW;
        if (top.meas_dropped < 255)
            top.meas_dropped++;
        return;
    }
    memcpy(top.meas[top.meas_count++], record, sizeof(top.meas[0]));
}

static void pop_meas(void)
{
    if (top.meas_count == 0)
        return;
    memmove(top.meas, top.meas + 1, (size_t)(top.meas_count - 1) * sizeof(top.meas[0]));
    top.meas_count--;
}

static void reject_job(const struct snp_desc *desc, int code)
{
    add_event(code, desc->tag);
    top.status |= code == EVENT_LATE ? ST_JOB_LATE : ST_JOB_NO_BANK;
    top.irq_status |= IRQ_JOB_REJECT;
}

/* Registers */
/* D = TIMING + G */
static long long timing_offset(void)
{
    return (long long)(short)((top.active[SH_TIMING] + track_top_g()) & 0xFFFF);
}

static int shadow_of(int addr)
{
    switch (addr) {
    case REG_TIMING:
        return SH_TIMING;
    case REG_WINDOW:
        return SH_WINDOW;
    case REG_NCO_INC:
        return SH_NCO_INC;
    case REG_CELL:
        return SH_CELL;
    case REG_FE_CFG:
        return SH_FE_CFG;
    case REG_AGC_CFG:
        return SH_AGC_CFG;
    case REG_AGC_LIMITS:
        return SH_AGC_LIMITS;
    case REG_CHEST_CFG:
        return SH_CHEST_CFG;
    case REG_EQ_CFG:
        return SH_EQ_CFG;
    default:
        return -1;
    }
}

static int shadow_mask(int index)
{
    static const int masks[SH_COUNT] = {0xFFFF,     0x3F,       -1,   0x01FF03FF, 0x7FF,
                                        0x0F3F1F01, 0x00FF1F1F, 0x33, 0xFF};

    return masks[index];
}

/* Front-end configuration, the increment held while a search burst needs it */
static int fe_push_config(int immediate)
{
    int nco = (int)(unsigned)(((long long)top.pending[SH_NCO_INC] + track_top_freq()) &
                              0xFFFFFFFFLL);

    if (top.nco_frozen)
        nco = top.nco_applied;
    snp_model_fe_config(immediate, top.pending[SH_FE_CFG], top.pending[SH_AGC_CFG],
                        top.pending[SH_AGC_LIMITS], nco);
    if (immediate)
        top.nco_applied = nco;
    return nco;
}

static void commit_shadows(void)
{
    memcpy(top.active, top.pending, sizeof(top.active));
}

static int job_symbol_mask(const struct snp_desc *desc)
{
    int mask = 0;
    int sym;

    for (sym = desc->start_sym; sym < desc->start_sym + desc->num_sym && sym < 14; sym++)
        mask |= 1 << sym;
    return mask;
}

/* First boundary at or after the enable, stepping whole slots */
static void start_boundaries(void)
{
    long long nominal = top.origin;
    long long offset = timing_offset();

    if (nominal + offset < top.count) {
        long long behind = top.count - (nominal + offset);

        nominal += ((behind + SNP_MODEL_SLOT_SAMPLES - 1) / SNP_MODEL_SLOT_SAMPLES) *
                   SNP_MODEL_SLOT_SAMPLES;
    }
    top.next_nominal = nominal;
    top.next_boundary = nominal + offset;
    top.have_boundary = 1;
    top.restart_due = 1;
}

/* Soft reset */
static void soft_reset(int held_tid)
{
    long long held = -1;
    long long seq;
    int open[16];
    int tag;
    int k;

    /* A second call in the same sample period with no beat taken redoes the first */
    if (top.reset_valid && top.reset_count == top.count && top.reset_takes == top.takes) {
        for (seq = top.reset_first; seq < top.reset_end; seq++)
            if (beat_at(seq)->consumed == 2)
                beat_at(seq)->consumed = 0;
        top.beat_end = top.reset_end;
        top.first_open = top.reset_first;
    }

    /* Keep the beat presented on the port */
    if (held_tid == -2) {
        if (top.first_open < top.beat_end)
            held = top.first_open;
    } else if (held_tid >= 0 && held_tid < 16) {
        for (seq = top.first_open; seq < top.beat_end; seq++)
            if (!beat_at(seq)->consumed && beat_at(seq)->out.beat[SNP_MODEL_BEAT_TID] == held_tid) {
                held = seq;
                break;
            }
    }

    /* Drop the rest, then queue the held beat and one closing beat per open tag */
    top.reset_valid = 1;
    top.reset_count = top.count;
    top.reset_first = top.first_open;
    top.reset_end = top.beat_end;
    top.reset_takes = top.takes;
    memcpy(open, top.open_packet, sizeof(open));
    for (seq = top.first_open; seq < top.beat_end; seq++)
        if (!beat_at(seq)->consumed)
            beat_at(seq)->consumed = 2;
    if (held >= 0) {
        struct snp_eq_output keep = beat_at(held)->out;

        tag = keep.beat[SNP_MODEL_BEAT_TID];
        open[tag] = !keep.beat[SNP_MODEL_BEAT_TLAST];
        beat_append(&keep, -1);
    }
    top.first_open = top.reset_end;
    for (tag = 0; tag < 16; tag++)
        top.tag_cursor[tag] = top.first_open;
    top.closing = 0;
    for (tag = 0; tag < 16; tag++) {
        struct snp_eq_output closing;

        if (!open[tag])
            continue;
        memset(&closing, 0, sizeof(closing));
        closing.beat[SNP_MODEL_BEAT_TID] = tag;
        closing.beat[SNP_MODEL_BEAT_TUSER] = 1;
        closing.beat[SNP_MODEL_BEAT_TLAST] = 1;
        beat_append(&closing, -2);
        top.closing++;
    }

    /* Clear the queue, staging, contexts and banks */
    snp_fe_abandon_symbol();
    top.queued = 0;
    top.have_last_t = 0;
    top.group_types = 0;
    top.have_rejected_t = 0;
    for (k = 0; k < 6; k++)
        top.staging[k] = 0;
    for (k = 0; k < BANKS; k++)
        top.slots[k].live = 0;
    for (k = 0; k < JOBS; k++)
        top.jobs[k].live = 0;
    memset(top.deferred, 0, sizeof(top.deferred));
    top.loaded_bank = -1;
    top.chest_job = -1;
    search.live = 0;
    snp_model_pss_clear();
    track_top_soft_reset();
}

static int closing_pending(void)
{
    return top.closing > 0;
}

/* Slot and job bookkeeping */
static int slots_in_flight(void)
{
    int count = 0;
    int k;

    for (k = 0; k < BANKS; k++)
        count += top.slots[k].live;
    return count;
}

static int jobs_in_use(void)
{
    int count = 0;
    int k;

    for (k = 0; k < JOBS; k++)
        count += top.jobs[k].live;
    return count + search.live;
}

/*
 * Job k of a slot while it runs. A finished job's context can be taken by a
 * job of the other slot, so the uid tells the two apart.
 */
static struct top_job *slot_job(const struct top_slot *slot, int k)
{
    struct top_job *job = &top.jobs[slot->jobs[k]];

    return job->live && job->uid == slot->job_uid[k] ? job : NULL;
}

/* Add a job to a slot, keeping its descriptor for the push checks */
static void slot_add_job(struct top_slot *slot, int index)
{
    slot->jobs[slot->job_count] = index;
    slot->job_uid[slot->job_count] = top.jobs[index].uid;
    slot->job_desc[slot->job_count] = top.jobs[index].desc;
    slot->job_count++;
}

static void check_release(int bank)
{
    struct top_slot *slot = &top.slots[bank];
    int k;

    if (!slot->live || top.count <= slot->deadline || (slot->written & slot->need) != slot->need)
        return;
    for (k = 0; k < slot->job_count; k++)
        if (slot_job(slot, k))
            return;
    slot->live = 0;
}

static void finish_job(int index)
{
    struct top_job *job = &top.jobs[index];

    if (!job->live)
        return;

    /* An SSB job ends with the later of its record and its last beat */
    if (job->desc.type == JOB_SSB && (!job->record_done || !job->beats_done))
        return;
    add_event(job->flagged ? EVENT_DONE_FLAGGED : EVENT_DONE, job->desc.tag);
    if (job->desc.irq || job->flagged)
        top.irq_status |= IRQ_JOB_DONE;
    job->live = 0;
    check_release(job->bank);
}

static int new_job(const int *words, int bank, int late)
{
    struct top_job *job;
    int index;
    int sym;

    for (index = 0; index < JOBS; index++)
        if (!top.jobs[index].live)
            break;
    if (index == JOBS)
        return -1;
    job = &top.jobs[index];
    memset(job, 0, sizeof(*job));
    job->live = 1;
    job->uid = ++top.uid;
    memcpy(job->words, words, sizeof(job->words));
    snp_desc_unpack(words, &job->desc);
    job->bank = bank;
    job->late = late;
    job->cell = top.active[SH_CELL];
    job->chest_cfg = (top.active[SH_CHEST_CFG] & ~3) |
                     track_top_ds_class(top.active[SH_CHEST_CFG] & 3);
    job->eq_cfg = top.active[SH_EQ_CFG];
    job->symbols = job_symbol_mask(&job->desc);
    job->next_sym = job->desc.start_sym;
    job->last_beat_sym = -1;
    for (sym = 0; sym < SNP_MODEL_SYMBOLS; sym++) {
        int sc[SNP_MODEL_SC];
        int count = 0;

        job->item_seq[sym] = -1;
        if ((job->symbols >> sym) & 1) {
            snp_model_rs_data(words, job->cell, sym, sc, &count);
            if (count > 0)
                job->last_beat_sym = sym;
        }
    }
    return index;
}

static void search_start(const struct snp_desc *desc, int bank);

/* Lowest bank held by neither a slot nor the search */
static int free_bank(void)
{
    int k;

    for (k = 0; k < BANKS; k++)
        if (!top.slots[k].live && !(search.live && search.bank == k))
            return k;
    return -1;
}

/* Dispatch from the queue head at the current counter */
static void dispatch(void)
{
    while (top.queued > 0) {
        struct queued_job *head = &top.queue[0];
        long long due = head->desc.t + timing_offset() - top.wake_lead;
        int bank = -1;
        int k;

        if (top.count < due)
            return;
        if (top.count == due && head->desc.type == JOB_SEARCH) {
            bank = free_bank();
            if (search.live || bank < 0)
                reject_job(&head->desc, EVENT_NO_BANK);
            else
                search_start(&head->desc, bank);
            memmove(top.queue, top.queue + 1, (size_t)(top.queued - 1) * sizeof(top.queue[0]));
            top.queued--;
            continue;
        }
        if (top.count == due && head->desc.type == JOB_SSB && !SSB_JOBS_BUILT) {
            top.search_missing = 1;
            return;
        }
        if (top.count > due) {
            reject_job(&head->desc, EVENT_LATE);
        } else if (top.have_rejected_t && top.rejected_t == head->desc.t) {
            reject_job(&head->desc, EVENT_NO_BANK);
        } else {
            for (k = 0; k < BANKS; k++)
                if (top.slots[k].live && top.slots[k].t == head->desc.t &&
                    top.slots[k].start == head->desc.t + timing_offset())
                    bank = k;

            /* First job of the slot takes the lowest free bank */
            if (bank < 0) {
                bank = free_bank();
                if (bank >= 0) {
                    struct top_slot *slot = &top.slots[bank];

                    memset(slot, 0, sizeof(*slot));
                    slot->live = 1;
                    slot->uid = ++top.uid;
                    slot->t = head->desc.t;
                    slot->start = head->desc.t + timing_offset();
                    slot->deadline = slot->start + top.deadline;
                    memset(&top.banks[bank], 0, sizeof(top.banks[bank]));
                    if (top.loaded_bank == bank)
                        top.loaded_bank = -1;
                }
            }
            if (bank < 0) {
                top.have_rejected_t = 1;
                top.rejected_t = head->desc.t;
                reject_job(&head->desc, EVENT_NO_BANK);
            } else {
                struct top_slot *slot = &top.slots[bank];
                int index = slot->job_count < SLOT_JOBS ? new_job(head->words, bank, 0) : -1;

                if (index < 0) {
                    reject_job(&head->desc, EVENT_NO_BANK);
                } else {
                    slot_add_job(slot, index);
                    slot->need |= top.jobs[index].symbols | head->desc.capture;
                }
            }
        }
        memmove(top.queue, top.queue + 1, (size_t)(top.queued - 1) * sizeof(top.queue[0]));
        top.queued--;
    }
}

/* Grid and estimates of one slot in the unit-level stores */
static void load_job(int index)
{
    struct top_job *job = &top.jobs[index];
    struct top_slot *slot = &top.slots[job->bank];

    if (top.loaded_bank != job->bank || top.loaded_slot != slot->uid ||
        top.loaded_version != slot->version) {
        memcpy(&snp_grid_store, &top.banks[job->bank], sizeof(snp_grid_store));
        top.loaded_bank = job->bank;
        top.loaded_slot = slot->uid;
        top.loaded_version = slot->version;
        top.chest_job = -1;
    }
    if (top.chest_job != job->uid || top.chest_slot != slot->uid ||
        top.chest_version != slot->version) {
        snp_model_chest_run(job->words, job->cell, job->chest_cfg, slot->adv);
        top.chest_job = job->uid;
        top.chest_slot = slot->uid;
        top.chest_version = slot->version;
    }
}

/* Symbols a (job, symbol) item waits for */
static int item_needs(const struct top_job *job, int sym)
{
    const struct snp_desc *desc = &job->desc;

    /* A PBCH symbol needs itself and SSB symbol 1, which sets E_ref */
    if (desc->type == JOB_SSB)
        return ((1 << sym) | (sym > desc->start_sym ? 2 << desc->start_sym : 0)) & 0x3FFF;
    int estimates = desc->type == 2 ? job->symbols : (desc->dmrs_pos & job->symbols);
    int first = estimates & -estimates;
    int reach = (2 << sym) - 1;
    int needed = (1 << sym) | first | (estimates & reach);

    if (desc->type == 3 && desc->dmrs_double)
        needed |= (needed & estimates) << 1;
    return needed & 0x3FFF;
}

static int item_ready(const struct top_job *job, int sym)
{
    const struct top_slot *slot = &top.slots[job->bank];
    int needed = item_needs(job, sym);

    return slot->started && (slot->written & needed) == needed;
}

static int compute_item(int index, int sym, struct snp_eq_output *out)
{
    struct top_job *job = &top.jobs[index];
    int count;
    int k;

    load_job(index);
    count = snp_eq_symbol(job->words, job->cell, job->eq_cfg, sym, out, SYMBOL_BEATS);
    if (count > 0 && sym == job->last_beat_sym)
        out[count - 1].beat[SNP_MODEL_BEAT_TLAST] = 1;
    for (k = 0; k < count; k++)
        if (out[k].beat[SNP_MODEL_BEAT_TUSER] & 1)
            job->flagged = 1;
    return count;
}

static void produce_item(int index, int sym)
{
    static struct snp_eq_output out[SYMBOL_BEATS];
    struct top_job *job = &top.jobs[index];
    int count = compute_item(index, sym, out);
    int k;

    job->item_seq[sym] = top.beat_end;
    job->item_count[sym] = count > 0 ? count : 0;
    for (k = 0; k < count; k++)
        beat_append(&out[k], index);
    job->produced |= 1 << sym;

    /* A job without data REs finishes after its last symbol */
    if (job->last_beat_sym < 0 && job->produced == job->symbols) {
        job->beats_done = 1;
        finish_job(index);
    }
}

static int slot_order(int *order)
{
    int count = 0;
    int k;

    for (k = 0; k < BANKS; k++)
        if (top.slots[k].live)
            order[count++] = k;
    if (count == 2 && top.slots[order[0]].uid > top.slots[order[1]].uid) {
        int swap = order[0];

        order[0] = order[1];
        order[1] = swap;
    }
    return count;
}

/* Emit every item whose data is in, oldest slot first, symbol then job */
static void produce(void)
{
    int order[BANKS];
    int count = slot_order(order);
    int blocked = 0;
    int position;

    for (position = 0; position < count && !blocked; position++) {
        struct top_slot *slot = &top.slots[order[position]];

        while (slot->next_sym < SNP_MODEL_SYMBOLS && !blocked) {
            while (slot->next_job < slot->job_count) {
                int index = slot->jobs[slot->next_job];
                struct top_job *job = slot_job(slot, slot->next_job);

                if (job && !job->late &&
                    ((job->symbols >> slot->next_sym) & 1) &&
                    !((job->produced >> slot->next_sym) & 1)) {
                    if (!item_ready(job, slot->next_sym)) {
                        blocked = 1;
                        break;
                    }
                    produce_item(index, slot->next_sym);
                }
                slot->next_job++;
            }
            if (!blocked) {
                slot->next_sym++;
                slot->next_job = 0;
            }
        }
    }

    /* Late jobs run as their own backlog */
    for (position = 0; position < count; position++) {
        struct top_slot *slot = &top.slots[order[position]];
        int k;

        for (k = 0; k < slot->job_count; k++) {
            int index = slot->jobs[k];
            struct top_job *job = slot_job(slot, k);

            if (!job || !job->late)
                continue;
            while (job->live && job->next_sym < job->desc.start_sym + job->desc.num_sym &&
                   item_ready(job, job->next_sym)) {
                produce_item(index, job->next_sym);
                job->next_sym++;
            }
        }
    }
}

/* Tracking inputs of one transformed symbol: correlation, then DMRS records */
static void track_symbol(int bank, int sym, long long first)
{
    struct top_slot *slot = &top.slots[bank];
    int k;

    if (!((slot->overrun >> sym) & 1))
        track_top_cp(top.count, bank, sym, slot->adv, (const int(*)[4])top.history,
                     HISTORY_MASK, first);
    for (k = 0; k < slot->job_count; k++) {
        struct top_job *job = slot_job(slot, k);

        if (job && job->desc.type == 3)
            track_top_dmrs(top.count, bank, job->uid, job->words, job->cell, &top.banks[bank],
                           sym, slot->adv, slot->ramp[sym]);
    }
}

/* Loop outputs of slot m - 2 at the boundary that starts slot m */
static void track_boundary(long long index)
{
    int has_job = 0;
    int has_pdsch = 0;
    int bank;
    int k;

    for (bank = 0; bank < BANKS; bank++) {
        struct top_slot *slot = &top.slots[bank];

        if (!slot->live || slot->start != index)
            continue;
        for (k = 0; k < slot->job_count; k++) {
            struct top_job *job = slot_job(slot, k);

            if (!job || job->late)
                continue;
            has_job = 1;
            if (job->desc.type == 3)
                has_pdsch = 1;
        }
    }
    if (track_top_boundary(index + 1, (int)(top.boundary_count & 0x3FFF), (int)timing_offset(),
                           top.restart_due, has_job, has_pdsch))
        top.status |= ST_MEAS_MISSING;
    top.restart_due = 0;
}

/* Count the samples of [first, end) that snp_fe did not take */
static void count_untaken_reads(long long first, long long end)
{
    long long n;

    for (n = first < 0 ? 0 : first; n < end; n++)
        if (top.untaken[n & HISTORY_MASK])
            top.untaken_reads++;
}

/* Drift, slot close and the live D of every sample */
static void track_sample(long long index)
{
    int record[4];

    if (track_top_sample_record(index + 1, top.enable, record))
        add_meas(record);
    track_top_live_d((int)timing_offset());
}

/* Drift at the first sample of each FFT window of the current slot */
static void capture_ramp(long long index)
{
    long long offset = index - top.slot_start;
    int bank;
    int l;

    for (l = 0; l < SNP_MODEL_SYMBOLS; l++) {
        if (offset != snp_model_sym_offset(l) + snp_model_sym_cp(l) - top.slot_adv)
            continue;
        for (bank = 0; bank < BANKS; bank++) {
            struct top_slot *slot = &top.slots[bank];

            if (slot->live && slot->started && slot->start == top.slot_start)
                slot->ramp[l] = track_top_ramp();
        }
    }
}

/*
 * Double-precision grid of one antenna: the DFT of the same front-end words,
 * compensated by the exact gain and the table phase. The double-precision
 * estimation and equalization read it, so the accuracy bound also covers the
 * FFT and the grid.
 */
static void transform_float(struct snp_model_grid_store *grid, int sym, int gain, int ramp,
                            const int *word_re, const int *word_im, int antenna)
{
    const double pi = 3.14159265358979323846;
    static double in_re[SNP_MODEL_FFT_N];
    static double in_im[SNP_MODEL_FFT_N];
    static double out_re[SNP_MODEL_FFT_N];
    static double out_im[SNP_MODEL_FFT_N];
    long long theta;
    double scale;
    double angle;
    int n;
    int k;

    for (n = 0; n < SNP_MODEL_FFT_N; n++) {
        in_re[n] = word_re[n];
        in_im[n] = word_im[n];
    }
    snp_model_dft(0, in_re, in_im, out_re, out_im);
    theta = ((long long)(unsigned)top.carrier_inc *
             (snp_model_sym_offset(sym) + snp_model_sym_cp(sym))) & 0xFFFFFFFFLL;
    angle = 2.0 * pi * snp_phase_index(theta) / 1024.0;
    scale = pow(2.0, -gain / 4.0);
    for (k = 0; k < SNP_MODEL_SC; k++) {
        int bin = (k - SNP_MODEL_SC / 2 + SNP_MODEL_FFT_N) % SNP_MODEL_FFT_N;
        double re = scale * out_re[bin];
        double im = scale * out_im[bin];
        double turn = angle + 2.0 * pi * (k - SNP_MODEL_SC / 2) * ramp /
                                  (65536.0 * SNP_MODEL_FFT_N);

        grid->float_re[sym][k][antenna] = re * cos(turn) - im * sin(turn);
        grid->float_im[sym][k][antenna] = re * sin(turn) + im * cos(turn);
    }
    grid->float_written = 1;
}

/* Transform the window of one symbol into its bank */
static void transform_symbol(int bank, int sym, int gain, int shift0, int shift1)
{
    static int in_re[2][SNP_MODEL_FFT_N];
    static int in_im[2][SNP_MODEL_FFT_N];
    static int bin_re[SNP_MODEL_FFT_N];
    static int bin_im[SNP_MODEL_FFT_N];
    static int sc_re[SNP_MODEL_SC];
    static int sc_im[SNP_MODEL_SC];
    struct top_slot *slot = &top.slots[bank];
    struct snp_model_grid_store *grid = &top.banks[bank];
    long long first = slot->start + snp_model_sym_offset(sym) + snp_model_sym_cp(sym) - slot->adv;
    int shifts[2];
    int antenna;
    int n;
    int k;

    shifts[0] = shift0;
    shifts[1] = shift1;
    count_untaken_reads(slot->start + snp_model_sym_offset(sym), first + SNP_MODEL_FFT_N);
    for (n = 0; n < SNP_MODEL_FFT_N; n++) {
        const int *word = top.history[(first + n) & HISTORY_MASK];
        int zero = (slot->overrun >> sym) & 1;

        for (antenna = 0; antenna < 2; antenna++) {
            in_re[antenna][n] = zero ? 0 : word[2 * antenna];
            in_im[antenna][n] = zero ? 0 : word[2 * antenna + 1];
        }
    }
    for (antenna = 0; antenna < 2; antenna++) {
        int exponent;
        int out_shift;

        transform_float(grid, sym, gain, slot->ramp[sym], in_re[antenna], in_im[antenna],
                        antenna);
        out_shift = snp_model_fft(0, shifts[antenna], in_re[antenna], in_im[antenna], bin_re,
                                  bin_im);
        snp_model_grid_symbol_ramp(top.carrier_inc, sym, gain,
                                   snp_model_fft_exponent(shifts[antenna], out_shift),
                                   slot->ramp[sym], bin_re, bin_im, sc_re, sc_im, &exponent);
        for (k = 0; k < SNP_MODEL_SC; k++) {
            grid->re[sym][k][antenna] = sc_re[k];
            grid->im[sym][k][antenna] = sc_im[k];
        }
        grid->exponent[sym][antenna] = exponent;
        for (k = 0; k < SNP_MODEL_SC; k++)
            if (sc_re[k] >= 32767 || sc_re[k] <= -32768 || sc_im[k] >= 32767 ||
                sc_im[k] <= -32768)
                grid_saturated++;
    }
    grid->overrun[sym] = (slot->overrun >> sym) & 1;
    slot->written |= 1 << sym;
    slot->version++;
    track_symbol(bank, sym, first);
}

/* SSB jobs whose four symbols are written: snp_sss, the record and the end */
static void ssb_jobs_check(int bank)
{
    struct top_slot *slot = &top.slots[bank];
    int k;

    if (!slot->live)
        return;
    for (k = 0; k < slot->job_count; k++) {
        struct top_job *job = slot_job(slot, k);
        struct snp_sss_item item;
        struct snp_sss_result result;
        int record[4];
        int cell;
        int k_ssb;

        if (!job || job->desc.type != JOB_SSB || job->record_done ||
            (slot->written & job->symbols) != job->symbols)
            continue;
        cell = top.active[SH_CELL] & 0x3FF;
        k_ssb = SNP_FIELD(job->words[5], 18, 4);
        item.grid = &top.banks[bank];
        item.pss_sym = job->desc.start_sym;
        item.first_sc = 12 * job->desc.rb_start + k_ssb;
        item.nid2 = cell % 3;
        item.nid1 = cell / 3;
        item.metrics = NULL;
        item.phase = NULL;
        item.first_burst = 1;
        item.advance = slot->adv;
        snp_sss_run(&item, &result);
        snp_model_meas_pack(1, job->desc.tag, cell, result.ibar % 4, result.ibar / 4, 0, 0,
                            result.ibar == job->desc.ssb_index + 4 * job->desc.half_frame,
                            job->desc.t, result.fine_cfo, result.rsrp, result.sinr,
                            result.dmrs_field, record);
        add_meas(record);
        job->record_done = 1;
        finish_job(slot->jobs[k]);
    }
}

/* Symbol record from the front end */
static void symbol_record(int sym, int gain, int shift0, int shift1)
{
    int bank;

    for (bank = 0; bank < BANKS; bank++) {
        struct top_slot *slot = &top.slots[bank];
        long long last;

        if (!slot->live || !slot->started || slot->start != top.tick_slot[sym] ||
            !((slot->need >> sym) & 1) || ((slot->written >> sym) & 1))
            continue;
        last = slot->start + snp_model_sym_offset(sym) + snp_model_sym_cp(sym) - slot->adv +
               SNP_MODEL_FFT_N - 1;

        /* A shortened last symbol leaves the window open past its record */
        if (last >= top.count) {
            struct deferred_window *wait = &top.deferred[bank * SNP_MODEL_SYMBOLS + sym];

            wait->used = 1;
            wait->bank = bank;
            wait->slot = slot->uid;
            wait->sym = sym;
            wait->gain = gain;
            wait->shift0 = shift0;
            wait->shift1 = shift1;
            wait->last = last;
            continue;
        }
        transform_symbol(bank, sym, gain, shift0, shift1);
    }
    for (bank = 0; bank < BANKS; bank++)
        ssb_jobs_check(bank);
    produce();
    for (bank = 0; bank < BANKS; bank++)
        check_release(bank);
}

static void complete_deferred(void)
{
    int done = 0;
    int k;

    for (k = 0; k < BANKS * SNP_MODEL_SYMBOLS; k++) {
        struct deferred_window *wait = &top.deferred[k];
        struct top_slot *slot = &top.slots[wait->bank];

        if (!wait->used || wait->last >= top.count)
            continue;
        wait->used = 0;
        if (slot->live && slot->uid == wait->slot) {
            transform_symbol(wait->bank, wait->sym, wait->gain, wait->shift0, wait->shift1);
            ssb_jobs_check(wait->bank);
            done = 1;
        }
    }
    if (done)
        produce();
}

static void apply_write(int addr, int data);

/* Writes due at the current counter */
static void apply_due_writes(void)
{
    int k = 0;

    while (k < top.write_count) {
        if (top.writes[k].count <= top.count) {
            struct pending_write write = top.writes[k];

            memmove(top.writes + k, top.writes + k + 1,
                    (size_t)(top.write_count - k - 1) * sizeof(write));
            top.write_count--;
            apply_write(write.addr, write.data);
        } else {
            k++;
        }
    }
}

/* DRX sleep */
#define DRX_WAKE_HEAD 1
#define DRX_WAKE_PUSH 2
#define DRX_WAKE_DISABLE 3
#define DRX_WAKE_GATING 4
#define DRX_WAKE_SOFT_RESET 5

static int drx_max_lead(void)
{
    int leads[4];
    int largest = 0;
    int k;

    leads[0] = top.drx_lead0 & 0xFFFF;
    leads[1] = (top.drx_lead0 >> 16) & 0xFFFF;
    leads[2] = top.drx_lead1 & 0xFFFF;
    leads[3] = (top.drx_lead1 >> 16) & 0xFFFF;
    for (k = 0; k < 4; k++)
        if (leads[k] > largest)
            largest = leads[k];
    return largest;
}

/* Dispatch time T + D - LEAD of the queue head, below zero for a head already late; 0 with an empty queue */
static int head_due(long long *due)
{
    if (top.queued == 0)
        return 0;
    *due = top.queue[0].desc.t + timing_offset() - top.wake_lead;
    return 1;
}

/* A wake time before the head's dispatch time, stopping at zero */
static long long drx_before(long long due, int lead)
{
    return due < lead ? 0 : due - lead;
}

static void drx_wake(int cause)
{
    int entry = (top.sleeps - 1) % DRX_LOG;

    if (!top.asleep)
        return;
    top.asleep = 0;
    top.sleep_wake[entry] = top.count;
    top.sleep_cause[entry] = cause;
}

/*
 * Sleep and wake at the current counter. Sample n counts as asleep when the
 * block is asleep once the counter reads n. The drain starts as soon as the
 * last job has left and the units are idle. The model has no cycle timing of
 * its own, so it takes the idle state of the units from the caller with each
 * sample. The RTL decides per cycle, so its fall can come a few samples after
 * this one while snp_fe and snp_pss empty.
 */
static void drx_update(void)
{
    long long due = 0;
    int queued = head_due(&due);
    int entry;

    if (top.asleep) {
        if (queued && top.count >= due - drx_max_lead())
            drx_wake(DRX_WAKE_HEAD);
        return;
    }
    if (!top.drx_enable || !top.gate_cfg)
        return;
    if (slots_in_flight() > 0 || jobs_in_use() > 0 || closing_pending() || !top.work_idle)
        return;
    if (queued && due - top.count <= top.drx_sleep_lead)
        return;
    if (queued && top.count >= due - drx_max_lead())
        return;
    entry = top.sleeps % DRX_LOG;
    top.asleep = 1;
    top.sleep_fall[entry] = top.count;
    top.sleep_wake[entry] = -1;
    top.sleep_cause[entry] = 0;
    top.sleeps++;
}

/* Work at a new counter value */
static void process_time(void)
{
    int bank;

    apply_due_writes();
    complete_deferred();
    dispatch();
    for (bank = 0; bank < BANKS; bank++)
        check_release(bank);
    drx_update();
}

static void model_init(void)
{
    if (!top_ready)
        snp_model_top_reset();
}

int snp_model_top_reset(void)
{
    struct top_beat *beats = top.beats;
    long long capacity = top.beat_capacity;

    memset(&top, 0, sizeof(top));
    memset(&search, 0, sizeof(search));
    snp_model_pss_clear();
    top.beats = beats;
    top.beat_capacity = capacity;
    top.pending[SH_AGC_LIMITS] = 31 << 8;
    top.active[SH_AGC_LIMITS] = 31 << 8;
    top.loaded_bank = -1;
    top.chest_job = -1;
    top.search_cfg = SEARCH_CFG_RESET;
    top.search_period = SEARCH_PERIOD_RESET;
    top_ready = 1;
    snp_model_fe_reset();
    track_top_reset();
    grid_saturated = 0;
    return SNP_MODEL_OK;
}

int snp_model_top_soft_reset(void)
{
    model_init();
    soft_reset(-2);
    return SNP_MODEL_OK;
}

int snp_model_top_soft_reset_held(int tid)
{
    model_init();
    if (tid < -1 || tid > 15)
        return SNP_MODEL_E_ARG;
    soft_reset(tid);
    return SNP_MODEL_OK;
}

static int push_descriptor(const int *words);

/* One register write at the current counter */
static void apply_write(int addr, int data)
{
    int index = shadow_of(addr);

    if (index >= 0) {
        int value = data & shadow_mask(index);

        if (index == SH_WINDOW && value > 36)
            value = 36;
        top.pending[index] = value;
        if (!top.enable)
            top.active[index] = value;
        if (index == SH_FE_CFG || index == SH_AGC_CFG || index == SH_AGC_LIMITS ||
            index == SH_NCO_INC)
            fe_push_config(!top.enable);
        return;
    }
    if (addr >= REG_DESC0 && addr <= REG_DESC5) {
        top.staging[(addr - REG_DESC0) / 4] = data;
        return;
    }
    if (track_top_listed(addr)) {
        track_top_write(addr, data, top.enable);
        fe_push_config(!top.enable);
        track_top_live_d((int)timing_offset());
        return;
    }
    switch (addr) {
    case REG_CTRL:
        if ((data & 1) && !top.enable) {
            top.enable = 1;
            start_boundaries();
        } else if (!(data & 1) && top.enable) {
            top.enable = 0;
            top.have_boundary = 0;
            top.in_slot = 0;
        }
        if (data & 2) {
            drx_wake(DRX_WAKE_SOFT_RESET);
            soft_reset(-2);
        }
        break;
    case REG_STATUS:
        top.status &= ~data;
        if (data & ST_MEAS_OVERFLOW)
            top.meas_dropped = 0;
        break;
    case REG_IRQ_STATUS:
        top.irq_status &= ~data;
        break;
    case REG_IRQ_MASK:
        top.irq_mask = data & 0xF;
        break;
    case REG_PUSH:
        push_descriptor(top.staging);
        break;
    case REG_ORIGIN_LO:
        if (!top.enable)
            top.origin = (top.origin & ~0xFFFFFFFFLL) | (long long)(unsigned)data;
        break;
    case REG_ORIGIN_HI:
        if (!top.enable)
            top.origin = (top.origin & 0xFFFFFFFFLL) | ((long long)(unsigned)data << 32);
        break;
    case REG_CARRIER_INC:
        top.carrier_inc = data;
        break;
    case REG_WAKE_LEAD:
        top.wake_lead = data & 0xFFF;
        break;
    case REG_DEADLINE:
        top.deadline = data & 0x3FFF;
        break;
    case REG_GATE_CFG:
        top.gate_cfg = data & 1;
        if (!top.gate_cfg)
            drx_wake(DRX_WAKE_GATING);
        break;
    case REG_DRX_CFG:
        top.drx_enable = data & 1;
        if (!top.drx_enable)
            drx_wake(DRX_WAKE_DISABLE);
        break;
    case REG_DRX_SLEEP:
        top.drx_sleep_lead = data & 0xFFFFFF;
        break;
    case REG_DRX_LEAD0:
        top.drx_lead0 = data;
        break;
    case REG_DRX_LEAD1:
        top.drx_lead1 = data;
        break;
    case REG_SEARCH_CFG:
        top.search_cfg = data & 0xFFFFF;
        break;
    case REG_SEARCH_PERIOD:
        top.search_period = data & 0x1FFFFF;
        break;
    default:
        break;
    }
}

static int search_status(void);

static int register_listed(int addr)
{
    if (addr & 3)
        addr &= ~3;
    if (addr >= 0 && addr <= REG_PUSH)
        return 1;
    if (addr >= REG_SEARCH_CFG && addr <= REG_SEARCH_STATUS)
        return 1;
    if (addr >= REG_MEAS_STATUS && addr <= REG_MEAS3)
        return 1;
    if (track_top_listed(addr))
        return 1;
    if (addr >= REG_DRX_CFG && addr <= REG_DRX_SLEPT)
        return 1;
    return addr >= REG_COUNT_LO && addr <= REG_GATE_CFG;
}

int snp_model_top_reg_write(int addr, int data)
{
    model_init();
    addr &= 0xFFC;
    if (!register_listed(addr))
        return 1;
    apply_write(addr, data);
    dispatch();
    drx_update();
    return SNP_MODEL_OK;
}

int snp_model_top_reg_write_at(long long count, int addr, int data)
{
    model_init();
    addr &= 0xFFC;
    if (count < top.count)
        return SNP_MODEL_E_STATE;
    if (!register_listed(addr))
        return 1;
    if (count == top.count)
        return snp_model_top_reg_write(addr, data);
    if (top.write_count == PENDING_WRITES || addr == REG_PUSH)
        return SNP_MODEL_E_STATE;
    top.writes[top.write_count].count = count;
    top.writes[top.write_count].addr = addr;
    top.writes[top.write_count].data = data;
    top.write_count++;
    return SNP_MODEL_OK;
}

int snp_model_top_reg_read(int addr, int *data)
{
    int value = 0;
    int index;

    model_init();
    addr &= 0xFFC;
    *data = 0;
    if (!register_listed(addr))
        return 1;
    index = shadow_of(addr);
    if (index >= 0) {
        *data = top.pending[index];
        return SNP_MODEL_OK;
    }
    if (addr >= REG_DESC0 && addr <= REG_DESC5) {
        *data = top.staging[(addr - REG_DESC0) / 4];
        return SNP_MODEL_OK;
    }
    if (track_top_read(addr, data))
        return SNP_MODEL_OK;
    switch (addr) {
    case REG_ID:
        value = 0x534E5052;
        break;
    case REG_VERSION:
        value = 0x00010000;
        break;
    case REG_CTRL:
        value = top.enable | (closing_pending() << 1) |
                ((top.queued > 0 || jobs_in_use() > 0 || closing_pending()) << 2);
        break;
    case REG_STATUS:
        value = top.status;
        break;
    case REG_IRQ_STATUS:
        value = top.irq_status;
        break;
    case REG_IRQ_MASK:
        value = top.irq_mask;
        break;
    case REG_QUEUE_STATUS:
        value = top.queued | ((top.queued == QUEUE_DEPTH) << 8) | ((top.queued == 0) << 9) |
                (jobs_in_use() << 16) | (slots_in_flight() << 20);
        break;
    case REG_EVENT:
        if (pop_event(&value) != SNP_MODEL_OK)
            value = 0;
        break;
    case REG_COUNT_LO:
        value = (int)(unsigned)(top.count & 0xFFFFFFFFLL);
        top.count_hi_copy = (unsigned)((unsigned long long)top.count >> 32);
        break;
    case REG_COUNT_HI:
        value = (int)top.count_hi_copy;
        break;
    case REG_ORIGIN_LO:
        value = (int)(unsigned)(top.origin & 0xFFFFFFFFLL);
        break;
    case REG_ORIGIN_HI:
        value = (int)(unsigned)((unsigned long long)top.origin >> 32);
        break;
    case REG_CARRIER_INC:
        value = top.carrier_inc;
        break;
    case REG_AGC_STATUS:
        value = top.gain | (top.level << 8);
        break;
    case REG_WAKE_LEAD:
        value = top.wake_lead;
        break;
    case REG_DEADLINE:
        value = top.deadline;
        break;
    case REG_GATE_CFG:
        value = top.gate_cfg;
        break;
    case REG_SEARCH_CFG:
        value = top.search_cfg;
        break;
    case REG_SEARCH_PERIOD:
        value = top.search_period;
        break;
    case REG_SEARCH_STATUS:
        value = search_status();
        break;
    case REG_DRX_CFG:
        value = top.drx_enable;
        break;
    case REG_DRX_SLEEP:
        value = top.drx_sleep_lead;
        break;
    case REG_DRX_LEAD0:
        value = top.drx_lead0;
        break;
    case REG_DRX_LEAD1:
        value = top.drx_lead1;
        break;
    case REG_DRX_STATUS:
        value = top.asleep;
        break;
    case REG_DRX_SLEPT:
        value = (int)(unsigned)top.slept;
        break;
    case REG_MEAS_STATUS:
        value = top.meas_count | (top.meas_dropped << 8);
        break;
    case REG_MEAS0:
    case REG_MEAS0 + 4:
    case REG_MEAS0 + 8:
    case REG_MEAS3:
        if (top.meas_count > 0)
            value = top.meas[0][(addr - REG_MEAS0) / 4];
        if (addr == REG_MEAS3)
            pop_meas();
        break;
    default:
        break;
    }
    *data = value;
    return SNP_MODEL_OK;
}

/* Checks beyond the fields of one descriptor */
static int conflicts(const struct snp_desc *desc, int types, const int *masks)
{
    int mask = job_symbol_mask(desc);

    if ((types >> desc->type) & 1)
        return 1;

    /* A search shares its T with no other job */
    if (types != 0 && (desc->type == JOB_SEARCH || (types & (1 << JOB_SEARCH))))
        return 1;
    if (desc->type == 3 && ((types >> 2) & 1) && (masks[2] & mask))
        return 1;
    if (desc->type == 2 && ((types >> 3) & 1) && (masks[3] & mask))
        return 1;
    return 0;
}

/* Field checks of an SSB job, K_SSB taken from word 5 */
static int ssb_malformed(const struct snp_desc *desc, const int *words)
{
    int k_ssb = SNP_FIELD(words[5], 18, 4);

    if (desc->num_sym != 4 || desc->start_sym + desc->num_sym > 14)
        return 1;
    if (desc->rb_num == 0 || desc->rb_start + desc->rb_num > 25 || desc->slot > 9)
        return 1;
    if (desc->layers != 1 || desc->capture)
        return 1;
    return 12 * desc->rb_start + k_ssb > 60;
}

/* Slot with a capture that a PDSCH with this T can join */
static int capture_slot(const struct snp_desc *desc)
{
    int bank;
    int k;

    if (desc->type != 3)
        return -1;
    for (bank = 0; bank < BANKS; bank++) {
        struct top_slot *slot = &top.slots[bank];

        if (!slot->live || slot->t != desc->t || top.count > slot->deadline)
            continue;
        for (k = 0; k < slot->job_count; k++) {
            const struct snp_desc *member = &slot->job_desc[k];

            if (member->type == 2 && member->capture &&
                (job_symbol_mask(desc) & ~member->capture) == 0)
                return bank;
        }
    }
    return -1;
}

static int push_descriptor(const int *words)
{
    struct snp_desc desc;
    int join;
    int malformed;

    drx_wake(DRX_WAKE_PUSH);
    if (closing_pending())
        return SNP_MODEL_PUSH_SOFT_RESET;
    if (top.queued == QUEUE_DEPTH) {
        top.status |= ST_PUSH_FULL;
        return SNP_MODEL_PUSH_FULL;
    }
    snp_desc_unpack(words, &desc);
    join = capture_slot(&desc);

    if (desc.type == JOB_SEARCH)
        malformed = 0;
    else if (desc.type == JOB_SSB)
        malformed = ssb_malformed(&desc, words);
    else
        malformed = snp_desc_check(&desc);
    if (desc.type == 3 && desc.dmrs_type == 1 && desc.cdm_nodata > 2)
        malformed = 1;
    if (!malformed && join >= 0) {
        struct top_slot *slot = &top.slots[join];
        int types = 0;
        int masks[4] = {0, 0, 0, 0};
        int k;

        for (k = 0; k < slot->job_count; k++) {
            const struct snp_desc *member = &slot->job_desc[k];

            types |= 1 << member->type;
            masks[member->type] |= job_symbol_mask(member);
        }
        malformed = conflicts(&desc, types, masks);
    } else if (!malformed && top.have_last_t && desc.t == top.last_t) {
        malformed = conflicts(&desc, top.group_types, top.group_mask);
    }
    if (malformed) {
        top.status |= ST_PUSH_MALFORMED;
        return SNP_MODEL_PUSH_MALFORMED;
    }

    /* Late PDSCH joins the open capture */
    if (join >= 0) {
        struct top_slot *slot = &top.slots[join];
        int index = slot->job_count < SLOT_JOBS ? new_job(words, join, 1) : -1;

        if (index >= 0) {
            slot_add_job(slot, index);
            slot->need |= top.jobs[index].symbols;
            produce();
            return SNP_MODEL_PUSH_JOINED;
        }
    }

    if (top.have_last_t && desc.t < top.last_t) {
        top.status |= ST_PUSH_ORDER;
        return SNP_MODEL_PUSH_ORDER;
    }
    if (!top.have_last_t || desc.t != top.last_t) {
        top.group_types = 0;
        memset(top.group_mask, 0, sizeof(top.group_mask));
    }
    top.have_last_t = 1;
    top.last_t = desc.t;
    top.group_types |= 1 << desc.type;
    top.group_mask[desc.type] |= job_symbol_mask(&desc);
    memcpy(top.queue[top.queued].words, words, sizeof(top.queue[0].words));
    top.queue[top.queued].desc = desc;
    top.queued++;
    dispatch();
    return SNP_MODEL_PUSH_QUEUED;
}

int snp_model_top_push(const int *desc)
{
    int outcome;
    int k;

    model_init();
    for (k = 0; k < 6; k++)
        top.staging[k] = desc[k];
    outcome = push_descriptor(desc);
    drx_update();
    return outcome;
}

int snp_model_top_push_at(long long count, const int *desc)
{
    model_init();
    if (count != top.count)
        return SNP_MODEL_E_STATE;
    return snp_model_top_push(desc);
}

/* Search */

/* A cut symbol reports after the next boundary, for its samples before that boundary */
static void log_symbol(const int *out)
{
    int slot = top.record_count % SYMBOL_LOG;
    int sym = out[SNP_MODEL_FE_SYM_INDEX];

    top.record_start[slot] = top.tick_start[sym];
    top.record_end[slot] = top.tick_start[sym] + top.tick_len[sym] - 1;
    top.record_gain[slot] = out[SNP_MODEL_FE_SYM_GAIN];
    top.record_shift[slot][0] = out[SNP_MODEL_FE_SYM_SHIFT0];
    top.record_shift[slot][1] = out[SNP_MODEL_FE_SYM_SHIFT1];
    top.record_count++;
}

/* Symbol record whose interval holds a sample, or -1 while it has not come */
static int record_of(long long sample)
{
    int k;

    for (k = 0; k < SYMBOL_LOG && k < top.record_count; k++) {
        int slot = (top.record_count - 1 - k) % SYMBOL_LOG;

        if (top.record_start[slot] <= sample && sample <= top.record_end[slot])
            return slot;
    }
    return -1;
}

static int search_status(void)
{
    int valid = 0;
    int c;

    for (c = 0; c < CANDIDATES; c++) {
        int fields[8];

        snp_model_pss_candidate(c, fields);
        valid += fields[0];
    }
    if (!search.live && !search.periods_done)
        valid = 0;
    return search.live | ((search.live && search.burst <= 1) << 1) |
           ((search.periods_done & 15) << 4) | (valid << 8) | (snp_model_pss_best() << 12);
}

static void search_start(const struct snp_desc *desc, int bank)
{
    int bursts = SNP_FIELD(top.search_cfg, 16, 4);

    memset(&search, 0, sizeof(search));
    search.live = 1;
    search.tag = desc->tag;
    search.irq = desc->irq;
    search.bank = bank;
    search.start = desc->t + timing_offset();
    search.period = top.search_period;
    search.last = bursts > 2 ? bursts - 1 : 1;
    search.margin = SNP_FIELD(top.search_cfg, 8, 8);
    search.next_burst = search.start;
    search.hold_until = -1;
    snp_model_pss_start(SNP_FIELD(top.search_cfg, 0, 8));
}

/* Records in candidate order, then the done event */
static void search_end(void)
{
    int c;

    for (c = 0; c < CANDIDATES; c++)
        if (search.cand[c].served)
            add_meas(search.cand[c].record);
    add_event(EVENT_DONE, search.tag);
    if (search.irq)
        top.irq_status |= IRQ_JOB_DONE;
    search.live = 0;
    snp_model_pss_stop();
}

/* sss_lead over the candidates served in this search */
static int search_lead(void)
{
    struct snp_sss_lead_input cands[CANDIDATES];
    int c;

    for (c = 0; c < CANDIDATES; c++)
        cands[c] = search.cand[c].lead;
    return snp_sss_lead(search.margin, cands, CANDIDATES);
}

/* First sample of window s of a burst */
static long long search_window_first(const struct search_take *burst, int symbol)
{
    return burst->pss_first + SEARCH_SYMBOL_SPACING * symbol - burst->adv;
}

/* Windows of one burst of a candidate */
static void search_load(struct search_candidate *cand, const struct search_take *take)
{
    cand->had = 1;
    cand->pending = 1;
    cand->burst = *take;
    cand->written = 0;
}

/*
 * NCO increment changes wait from shortly before each burst marker until the
 * last window of every burst taken there has been written, so that the four
 * windows of a burst share one increment.
 */
static int search_nco_hold(long long index)
{
    if (!search.live)
        return 0;
    if (search.burst >= 1 && search.burst <= search.last &&
        index + SEARCH_HOLD_LEAD >= search.next_burst)
        return 1;
    return index <= search.hold_until;
}

/*
 * Gain drives wait over the same stretch, from a drive lead earlier, so that
 * a change driven before it has landed when the NCO hold begins
 */
static int search_gain_hold(long long index)
{
    if (!search.live)
        return 0;
    if (search.burst >= 1 && search.burst <= search.last &&
        index + SEARCH_HOLD_LEAD + GAIN_DRIVE_LEAD >= search.next_burst)
        return 1;
    return index <= search.hold_until;
}

/* snp_sss on one candidate whose four symbols are written */
static void search_serve(int c)
{
    struct search_candidate *cand = &search.cand[c];
    struct snp_sss_item item;
    struct snp_sss_result result;
    int cfo;

    item.grid = &cand->grid;
    item.pss_sym = SEARCH_PSS_SYM;
    item.first_sc = 30;
    item.nid2 = cand->burst.root;
    item.nid1 = -1;
    item.metrics = cand->metrics;
    item.phase = &cand->phase;
    item.first_burst = !cand->served || cand->served_gen != cand->burst.gen;
    item.advance = cand->burst.adv;
    snp_sss_run(&item, &result);
    cfo = (int)snp_model_sat((long long)cand->burst.cfo + 4096LL * result.shift + result.fine_cfo,
                             16);
    snp_model_meas_pack(0, search.tag, result.cell, result.ibar % 4, result.ibar / 4, c,
                        cand->burst.gen, result.found, cand->burst.pss_first, cfo, result.rsrp,
                        result.sinr, result.m1 & 0xFFFF, cand->record);
    cand->lead.served = 1;
    cand->lead.m1 = result.m1;
    cand->lead.m2 = result.m2;
    cand->lead.pbch_first = result.pbch_first;
    cand->lead.pbch_second = result.pbch_second;
    cand->served = 1;
    cand->served_gen = cand->burst.gen;
    cand->pending = 0;
    if (cand->held) {
        search_load(cand, &cand->next);
        cand->held = 0;
    }
}

/* Derotate one antenna of a search window at the burst's phase origin */
static void search_derotate(const struct search_take *burst, int symbol, int *re, int *im)
{
    unsigned rot_inc = ((unsigned)burst->cfo << SNP_MODEL_NCO_CFO_SHIFT) - (unsigned)burst->nco;

    snp_model_fft_derotate(rot_inc, SEARCH_SYMBOL_SPACING * symbol, SNP_MODEL_FFT_N, re, im);
}

/* Transform one window of a candidate into its grid symbol slot */
static void search_transform(int c, int symbol, int gain, const int *shifts)
{
    static int in_re[SNP_MODEL_FFT_N];
    static int in_im[SNP_MODEL_FFT_N];
    static int bin_re[SNP_MODEL_FFT_N];
    static int bin_im[SNP_MODEL_FFT_N];
    static int sc_re[SNP_MODEL_SC];
    static int sc_im[SNP_MODEL_SC];
    struct search_candidate *cand = &search.cand[c];
    int slot = SEARCH_PSS_SYM + symbol;
    long long first = search_window_first(&cand->burst, symbol);
    int antenna;
    int n;
    int k;

    count_untaken_reads(first, first + SNP_MODEL_FFT_N);
    for (antenna = 0; antenna < 2; antenna++) {
        int shift = shifts[antenna];
        int out_shift;
        int exponent;

        for (n = 0; n < SNP_MODEL_FFT_N; n++) {
            in_re[n] = top.history[(first + n) & HISTORY_MASK][2 * antenna];
            in_im[n] = top.history[(first + n) & HISTORY_MASK][2 * antenna + 1];
        }
        search_derotate(&cand->burst, symbol, in_re, in_im);
        out_shift = snp_model_fft(0, shift, in_re, in_im, bin_re, bin_im);
        snp_model_grid_symbol(top.carrier_inc, slot, gain, snp_model_fft_exponent(shift, out_shift),
                              bin_re, bin_im, sc_re, sc_im, &exponent);
        for (k = 0; k < SNP_MODEL_SC; k++) {
            cand->grid.re[slot][k][antenna] = sc_re[k];
            cand->grid.im[slot][k][antenna] = sc_im[k];
        }
        cand->grid.exponent[slot][antenna] = exponent;
    }
    cand->written |= 1 << symbol;
}

/*
 * Take every candidate of the table just published. The generation, timing,
 * frozen CFO, advance and increment are fixed here for all four windows. A
 * candidate whose burst before is not yet read keeps the take until it is.
 */
static void search_take_table(long long index)
{
    int c;

    for (c = 0; c < CANDIDATES; c++) {
        struct search_candidate *cand = &search.cand[c];
        struct search_take take;
        long long last;
        int fields[8];

        snp_model_pss_candidate(c, fields);
        if (!fields[0])
            continue;
        take.gen = fields[5];
        take.root = fields[2];
        take.cfo = fields[3];
        take.pss_first = index + fields[1];
        take.adv = top.active[SH_WINDOW];
        take.nco = top.nco_applied;

        /* Drop a take that would start within the gap after the burst before */
        if (cand->had &&
            search_window_first(&take, 0) - cand->burst.pss_first - SEARCH_BURST_SPAN <
                SEARCH_BURST_GAP)
            continue;
        last = search_window_first(&take, SNP_SSB_SYMBOLS_MODEL - 1) + SNP_MODEL_FFT_N - 1;
        if (last > search.hold_until)
            search.hold_until = last;
        if (cand->pending) {
            cand->next = take;
            cand->held = 1;
        } else {
            search_load(cand, &take);
        }
    }
}

/* A burst of some candidate is still to be written or read */
static int search_busy(void)
{
    int c;

    for (c = 0; c < CANDIDATES; c++)
        if (search.cand[c].pending || search.cand[c].held)
            return 1;
    return 0;
}

/* Burst marker, search tap, candidate windows and the end of the search */
static void search_sample(long long index, const int *out)
{
    int tap[4];
    int served;
    int c;

    if (index == search.next_burst) {
        snp_model_pss_burst();
        if (search.burst >= 1)
            search.periods_done++;

        /* End with no record when the first period found nothing */
        if (search.burst == 1) {
            int fields[8];
            int any = 0;

            for (c = 0; c < CANDIDATES; c++) {
                snp_model_pss_candidate(c, fields);
                any |= fields[0];
            }
            if (!any) {
                search_end();
                return;
            }
        }
        if (search.burst >= 1 && search.burst <= search.last)
            search_take_table(index);
        search.burst++;
        search.next_burst = index + search.period;
        if (search.burst > search.last && !search_busy()) {
            search_end();
            return;
        }
    }
    tap[0] = out[SNP_MODEL_FE_PSS_A0_I];
    tap[1] = out[SNP_MODEL_FE_PSS_A0_Q];
    tap[2] = out[SNP_MODEL_FE_PSS_A1_I];
    tap[3] = out[SNP_MODEL_FE_PSS_A1_Q];
    snp_model_pss_tap(tap);

    /* Windows served once the symbol record of their last sample is in */
    served = 0;
    for (c = 0; c < CANDIDATES; c++) {
        struct search_candidate *cand = &search.cand[c];
        int symbol;

        if (!cand->pending)
            continue;
        for (symbol = 0; symbol < SNP_SSB_SYMBOLS_MODEL; symbol++) {
            long long first = search_window_first(&cand->burst, symbol);
            long long last = first + SNP_MODEL_FFT_N - 1;
            int shifts[2];
            int record;
            int k;

            if ((cand->written >> symbol) & 1 || last > index)
                continue;
            record = record_of(last);
            if (record < 0)
                continue;

            /* Take the smaller shift of the records the window overlaps */
            shifts[0] = top.record_shift[record][0];
            shifts[1] = top.record_shift[record][1];
            for (k = 0; k < SYMBOL_LOG && k < top.record_count; k++) {
                int slot = (top.record_count - 1 - k) % SYMBOL_LOG;

                if (top.record_end[slot] < first || top.record_start[slot] > last)
                    continue;
                if (top.record_shift[slot][0] < shifts[0])
                    shifts[0] = top.record_shift[slot][0];
                if (top.record_shift[slot][1] < shifts[1])
                    shifts[1] = top.record_shift[slot][1];
            }
            search_transform(c, symbol, top.record_gain[record], shifts);
        }
        if (cand->written == 15) {
            search_serve(c);
            served = 1;
        }
    }

    /* End once the bursts of the last taking marker are read, or with a lead */
    if (served) {
        if (!search_busy() && (search.burst > search.last || search_lead()))
            search_end();
    }
}
/* One accepted sample pair, taken by snp_fe or not, giving the gain word */
static int top_sample(int a0_i, int a0_q, int a1_i, int a1_q, int taken)
{
    int adc[4];
    int out[SNP_MODEL_FE_OUT_WORDS];
    long long index;
    int boundary = 0;
    int sym_start = 0;
    int sym = 0;
    int sym_len = 0;
    int bank;

    model_init();
    index = top.count;
    if (top.asleep && top.slept < 0xFFFFFFFFLL)
        top.slept++;
    adc[0] = a0_i;
    adc[1] = a0_q;
    adc[2] = a1_i;
    adc[3] = a1_q;

    /* Boundary and shadow commit */
    if (top.enable && top.have_boundary && index == top.next_boundary) {
        long long next;

        boundary = 1;
        track_boundary(index);
        commit_shadows();
        top.nco_frozen = search_nco_hold(index);
        top.nco_applied = fe_push_config(0);
        top.slot_start = index;
        top.slot_adv = top.active[SH_WINDOW];
        top.in_slot = 1;
        if (top.boundary_count < BOUNDARY_LOG) {
            top.boundary_log[top.boundary_count] = index;
            top.boundary_adv[top.boundary_count] = top.slot_adv;
        }
        top.boundary_count++;
        top.next_nominal += SNP_MODEL_SLOT_SAMPLES;
        next = top.next_nominal + timing_offset();
        top.next_boundary = next > index ? next : index + 1;
        for (bank = 0; bank < BANKS; bank++)
            if (top.slots[bank].live && top.slots[bank].start == index) {
                top.slots[bank].started = 1;
                top.slots[bank].adv = top.slot_adv;
                memset(top.slots[bank].ramp, 0, sizeof(top.slots[bank].ramp));
            }
    }

    /* Symbol tick */
    if (top.in_slot) {
        long long offset = index - top.slot_start;
        int l;

        for (l = 0; l < SNP_MODEL_SYMBOLS; l++)
            if (offset == snp_model_sym_offset(l)) {
                sym_start = 1;
                sym = l;
                sym_len = l < 13 ? snp_model_sym_offset(l + 1) - snp_model_sym_offset(l)
                                 : (int)(top.next_boundary - index);
                top.tick_slot[l] = top.slot_start;
            }
    }
    if (sym_start) {
        top.tick_start[sym] = index;
        top.tick_len[sym] = sym_len;
    }
    track_sample(index);
    if (top.in_slot)
        capture_ramp(index);
    top.last_boundary = boundary;
    top.untaken[index & HISTORY_MASK] = !taken;

    /* An untaken sample leaves the buffer word as it was */
    snp_model_fe_gain_hold(search_gain_hold(index));
    if (taken) {
        snp_model_fe_sample(adc, sym_start, sym, sym_len, boundary, out);
        top.history[index & HISTORY_MASK][0] = out[SNP_MODEL_FE_BUF_A0_I];
        top.history[index & HISTORY_MASK][1] = out[SNP_MODEL_FE_BUF_A0_Q];
        top.history[index & HISTORY_MASK][2] = out[SNP_MODEL_FE_BUF_A1_I];
        top.history[index & HISTORY_MASK][3] = out[SNP_MODEL_FE_BUF_A1_Q];
    } else {
        snp_model_fe_skip(sym_start, sym_len, boundary, out);
        top.untaken_count++;
        if (search.live)
            top.untaken_reads++;
    }
    top.gain = out[SNP_MODEL_FE_GAIN];
    top.level = out[SNP_MODEL_FE_AGC_LEVEL];
    top.nco_history[index & HISTORY_MASK] = top.active[SH_NCO_INC];
    if (out[SNP_MODEL_FE_SYM_VALID])
        log_symbol(out);
    if (search.live)
        search_sample(index, out);
    top.count = index + 1;

    if (out[SNP_MODEL_FE_SYM_VALID])
        symbol_record(out[SNP_MODEL_FE_SYM_INDEX], out[SNP_MODEL_FE_SYM_GAIN],
                      out[SNP_MODEL_FE_SYM_SHIFT0], out[SNP_MODEL_FE_SYM_SHIFT1]);
    process_time();
    return top.gain;
}

int snp_model_top_sample_gain(int a0_i, int a0_q, int a1_i, int a1_q)
{
    return top_sample(a0_i, a0_q, a1_i, a1_q, 1);
}

/* Idle state of the units after the next sample, for the DRX drain */
int snp_model_top_work_idle(int idle)
{
    model_init();
    top.work_idle = idle != 0;
    return SNP_MODEL_OK;
}

int snp_model_top_sample_taken(int a0_i, int a0_q, int a1_i, int a1_q, int taken)
{
    top_sample(a0_i, a0_q, a1_i, a1_q, taken);
    return SNP_MODEL_OK;
}

/* Whether the last sample carried a slot boundary */
int snp_model_top_sample_boundary(void)
{
    return top.last_boundary;
}

long long snp_model_top_untaken(void)
{
    return top.untaken_count;
}

long long snp_model_top_untaken_reads(void)
{
    return top.untaken_reads;
}

int snp_model_top_sample(int a0_i, int a0_q, int a1_i, int a1_q)
{
    snp_model_top_sample_gain(a0_i, a0_q, a1_i, a1_q);
    return SNP_MODEL_OK;
}

long long snp_model_top_count(void)
{
    model_init();
    return top.count;
}

int snp_model_top_gain(void)
{
    model_init();
    return top.gain;
}

int snp_model_top_gain_next(void)
{
    model_init();
    return snp_model_fe_gain_next();
}

int snp_model_top_boundary(int index, long long *sample)
{
    model_init();
    if (index < 0 || index >= BOUNDARY_LOG)
        return SNP_MODEL_E_ARG;
    if (index >= top.boundary_count)
        return SNP_MODEL_E_EMPTY;
    *sample = top.boundary_log[index];
    return SNP_MODEL_OK;
}

int snp_model_top_window(long long slot_start, int sym, long long *sample)
{
    long long k;
    int adv = -1;

    model_init();
    if (sym < 0 || sym >= SNP_MODEL_SYMBOLS)
        return SNP_MODEL_E_ARG;
    for (k = 0; k < top.boundary_count && k < BOUNDARY_LOG; k++)
        if (top.boundary_log[k] == slot_start)
            adv = top.boundary_adv[k];
    if (adv < 0)
        return SNP_MODEL_E_EMPTY;
    *sample = slot_start + snp_model_sym_offset(sym) + snp_model_sym_cp(sym) - adv;
    return SNP_MODEL_OK;
}

int snp_model_top_beats_ready(int tid)
{
    long long seq;
    int count = 0;

    model_init();
    for (seq = top.first_open; seq < top.beat_end; seq++) {
        const struct top_beat *beat = beat_at(seq);

        if (!beat->consumed && (tid < 0 || beat->out.beat[SNP_MODEL_BEAT_TID] == tid))
            count++;
    }
    return count;
}

int snp_model_top_beats_pending(void)
{
    return snp_model_top_beats_ready(-1);
}

/* Take one beat, finishing its job on TLAST */
static int take_beat(long long seq, int *beat)
{
    struct top_beat *record = beat_at(seq);
    int tag = record->out.beat[SNP_MODEL_BEAT_TID];
    int last = record->out.beat[SNP_MODEL_BEAT_TLAST];
    int job = record->job;

    memcpy(beat, record->out.beat, sizeof(record->out.beat));
    record->consumed = 1;
    top.takes++;
    top.last_taken = record->out;
    top.last_taken_valid = 1;
    if (record->out.beat[SNP_MODEL_BEAT_TKEEP] != 0)
        top.open_packet[tag] = !last;
    else
        top.open_packet[tag] = 0;
    if (job == -2 && top.closing > 0)
        top.closing--;
    advance_first_open();
    if (last && job >= 0) {
        top.jobs[job].beats_done = 1;
        finish_job(job);
    }
    beat_compact();
    return SNP_MODEL_OK;
}

int snp_model_top_next_beat_tid(int tid, int *beat)
{
    long long seq;

    model_init();
    if (tid < 0 || tid > 15)
        return SNP_MODEL_E_ARG;
    seq = top.tag_cursor[tid] > top.first_open ? top.tag_cursor[tid] : top.first_open;
    while (seq < top.beat_end &&
           (beat_at(seq)->consumed || beat_at(seq)->out.beat[SNP_MODEL_BEAT_TID] != tid))
        seq++;
    top.tag_cursor[tid] = seq;
    if (seq >= top.beat_end)
        return SNP_MODEL_E_EMPTY;
    return take_beat(seq, beat);
}

int snp_model_top_next_beat(int tid, int *beat)
{
    model_init();
    if (tid >= 0)
        return snp_model_top_next_beat_tid(tid, beat);
    advance_first_open();
    if (top.first_open >= top.beat_end)
        return SNP_MODEL_E_EMPTY;
    return take_beat(top.first_open, beat);
}

int snp_model_top_last_symbol(double *re, double *im, double *sinr)
{
    model_init();
    if (!top.last_taken_valid)
        return SNP_MODEL_E_EMPTY;
    if (snp_model_is_float()) {
        *re = top.last_taken.float_re;
        *im = top.last_taken.float_im;
        *sinr = top.last_taken.float_sinr;
    } else {
        *re = top.last_taken.fixed_re;
        *im = top.last_taken.fixed_im;
        *sinr = top.last_taken.fixed_sinr;
    }
    return SNP_MODEL_OK;
}

int snp_model_top_next_event(int *record)
{
    model_init();
    return pop_event(record);
}

int snp_model_top_next_meas(int *record)
{
    model_init();
    if (top.meas_count == 0)
        return SNP_MODEL_E_EMPTY;
    memcpy(record, top.meas[0], sizeof(top.meas[0]));
    pop_meas();
    return SNP_MODEL_OK;
}

int snp_model_top_meas_write(const int *record)
{
    model_init();
    add_meas(record);
    return SNP_MODEL_OK;
}

int snp_model_top_search_missing(void)
{
    model_init();
    return top.search_missing;
}

int snp_model_top_status(void)
{
    model_init();
    return top.status;
}

int snp_model_top_irq_status(void)
{
    model_init();
    return top.irq_status;
}

/* Overrun seen on the block: zero the symbol and redo what read it */
int snp_model_top_overrun(int bank, int sym)
{
    static struct snp_eq_output out[SYMBOL_BEATS];
    struct top_slot *slot;
    int result = SNP_MODEL_OK;
    int k;

    model_init();
    if (bank < 0 || bank >= BANKS || sym < 0 || sym >= SNP_MODEL_SYMBOLS)
        return SNP_MODEL_E_ARG;
    slot = &top.slots[bank];
    if (!slot->live || !((slot->need >> sym) & 1))
        return SNP_MODEL_E_ARG;
    top.status |= ST_FFT_OVERRUN;
    top.irq_status |= IRQ_OVERRUN;
    if ((slot->overrun >> sym) & 1)
        return SNP_MODEL_OK;
    slot->overrun |= 1 << sym;
    if (!((slot->written >> sym) & 1))
        return SNP_MODEL_OK;

    /* Zero the stored REs, keep the exponents */
    memset(top.banks[bank].re[sym], 0, sizeof(top.banks[bank].re[sym]));
    memset(top.banks[bank].im[sym], 0, sizeof(top.banks[bank].im[sym]));
    memset(top.banks[bank].float_re[sym], 0, sizeof(top.banks[bank].float_re[sym]));
    memset(top.banks[bank].float_im[sym], 0, sizeof(top.banks[bank].float_im[sym]));
    top.banks[bank].overrun[sym] = 1;
    slot->version++;

    for (k = 0; k < slot->job_count; k++) {
        int index = slot->jobs[k];
        struct top_job *job = slot_job(slot, k);
        int l;

        if (!job)
            continue;
        for (l = 0; l < SNP_MODEL_SYMBOLS; l++) {
            int count;
            int n;

            if (!((job->produced >> l) & 1))
                continue;
            count = compute_item(index, l, out);
            if (count != job->item_count[l])
                return SNP_MODEL_E_STATE;
            for (n = 0; n < count; n++) {
                long long seq = job->item_seq[l] + n;
                struct top_beat *beat;

                if (seq < top.beat_base)
                    return SNP_MODEL_E_STATE;
                beat = beat_at(seq);
                if (beat->consumed) {
                    if (memcmp(beat->out.beat, out[n].beat, sizeof(out[n].beat)))
                        result = SNP_MODEL_E_STATE;
                    continue;
                }
                beat->out = out[n];
            }
        }
    }
    return result;
}

int snp_model_top_overrun_at(long long t, int sym)
{
    int bank;

    model_init();
    for (bank = 0; bank < BANKS; bank++)
        if (top.slots[bank].live && top.slots[bank].t == t)
            return snp_model_top_overrun(bank, sym);
    return SNP_MODEL_E_ARG;
}

/* Stored REs at a 16-bit limit since reset */
int snp_model_top_grid_saturated(void)
{
    return grid_saturated;
}

int snp_model_top_bank_of(long long t)
{
    int bank;

    model_init();
    for (bank = 0; bank < BANKS; bank++)
        if (top.slots[bank].live && top.slots[bank].t == t)
            return bank;
    return SNP_MODEL_E_EMPTY;
}

/* DRX sleep as the model follows it */
int snp_model_top_drx_asleep(void)
{
    model_init();
    return top.asleep;
}

long long snp_model_top_drx_slept(void)
{
    model_init();
    return top.slept;
}

int snp_model_top_drx_sleeps(void)
{
    model_init();
    return top.sleeps;
}

int snp_model_top_drx_interval(int index, long long *fall, long long *wake, int *cause)
{
    model_init();
    if (index < 0 || index >= top.sleeps || index < top.sleeps - DRX_LOG)
        return SNP_MODEL_E_ARG;
    *fall = top.sleep_fall[index % DRX_LOG];
    *wake = top.sleep_wake[index % DRX_LOG];
    *cause = top.sleep_cause[index % DRX_LOG];
    return SNP_MODEL_OK;
}

long long snp_model_top_drx_wake_due(void)
{
    long long due;

    model_init();
    if (!head_due(&due))
        return -1;
    return drx_before(due, drx_max_lead());
}

/* First sample of the head that snp_fe takes after a wake, the dispatch with a zero lead */
long long snp_model_top_drx_fe_open(void)
{
    long long due;

    model_init();
    if (!head_due(&due))
        return -1;
    return drx_before(due, top.drx_lead0 & 0xFFFF);
}
