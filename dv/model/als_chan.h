#ifndef ALS_CHAN_H
#define ALS_CHAN_H

#ifdef __cplusplus
extern "C" {
#endif

/* pattern codes for als_chan_write_sector */
#define ALS_CHAN_RANDOM (-1)
#define ALS_CHAN_ALL_TRANSITION (-2)
#define ALS_CHAN_ALL_ONES (-3)
/* runs of 200 to 400 equal bits, each after a burst of 4 to 16 random bits, from the track's own stream */
#define ALS_CHAN_LONG_RUNS (-4)

/* channel handle */
void *als_chan_create(int seed);
void als_chan_free(void *chan);

/* settings: snr_db, jitter, ar, pw50, xtalk, xtalk_reader1, t2_offset, t2_phase, gain, noiseless,
   neighbour_weight; an unknown name is reported on stderr and ignored. xtalk is the crosstalk of either track
   into the other's reader, and a non-negative xtalk_reader1 (reset -1) replaces it for track 2 into reader 1 */
void als_chan_set(void *chan, const char *name, double value);
double als_chan_get(void *chan, const char *name);

/* written bits; data_seed_or_pattern >= 0 seeds the data, -1 continues the channel's own stream
   for the track; bits not yet written read as zero amplitude, so write ahead of the samples */
void als_chan_write_sector(void *chan, int track, int preamble_bits, unsigned sync_mark, int data_bits,
                           int data_seed_or_pattern);
void als_chan_write_bit(void *chan, int track, int bit);
int als_chan_bit(void *chan, int track, int index);
int als_chan_bit_count(void *chan, int track);

/* reader samples at track-1 instants: 7-bit ADC code, value before rounding, noiseless value */
int als_chan_sample(void *chan, int reader, long index);
double als_chan_analog(void *chan, int reader, long index);
double als_chan_clean(void *chan, int reader, long index);

/* track-2 timing; true tau is k - t[j] for the last track-2 centre t[j] <= k, so it lies in
   [0, 1 - t2_offset) and a phase error against the loop must be taken modulo one bit */
double als_chan_t2_instant(void *chan, long j);
double als_chan_true_tau(void *chan, long k);

#ifdef __cplusplus
}
#endif

#endif
