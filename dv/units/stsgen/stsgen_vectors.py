#!/usr/bin/env python3
"""Keystream unit test script and expected blocks.

Plays a key store model (slots, loaded flags, high-water marks) over a
fixed list of directed steps followed by random jobs, and writes one step
per line for tb_mrm_stsgen. Expected keystream blocks come from AES-CTR in
the cryptography package.

Usage: stsgen_vectors.py OUT_FILE [--seed N] [--random-jobs N]
"""

import argparse
import os
import random

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

SLOTS = 8
TOP = 1 << 128


def keystream(key, seed, blocks):
    """Return blocks of AES-128-CTR keystream from counter seed."""
    encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")),
                       modes.CTR(seed.to_bytes(16, "big"))).encryptor()
    data = encryptor.update(bytes(16 * blocks)) + encryptor.finalize()
    return [int.from_bytes(data[16 * i:16 * i + 16], "big") for i in range(blocks)]


class Model:
    def __init__(self, out):
        self.out = out
        self.reset_state()

    def reset_state(self):
        self.key = [0] * SLOTS
        self.loaded = [False] * SLOTS
        self.mark = [0] * SLOTS

    def emit(self, text):
        self.out.append(text)

    def status(self):
        loaded = sum(1 << s for s in range(SLOTS) if self.loaded[s])
        exhausted = sum(1 << s for s in range(SLOTS) if self.mark[s] == TOP)
        self.emit(f"status {loaded:02x} {exhausted:02x}")

    def commit(self, slot, key):
        self.key[slot] = key
        self.loaded[slot] = True
        self.mark[slot] = 0
        self.emit(f"commit {slot} {key:032x}")

    def clear(self, slot):
        self.key[slot] = 0
        self.loaded[slot] = False
        self.mark[slot] = 0

    def zeroize(self, slot):
        self.clear(slot)
        self.emit(f"zeroize {slot}")

    def zeroize_all(self):
        for slot in range(SLOTS):
            self.clear(slot)
        self.emit("zeroize_all")

    def reset(self):
        self.reset_state()
        self.emit("reset")

    def job(self, slot, lengths, seed, consume=None, action="end", action_slot=0):
        """One job. action: end, abort (seq_end after consume blocks),
        zeroize (KEY_CMD.ZEROIZE of action_slot after consume blocks),
        zeroize_all, reset (rst_n after consume blocks), check_zeroize or
        check_commit (KEY_CMD on action_slot during the key check) or
        check_end (seq_end during the key check)."""
        pulses = sum(lengths)
        blocks = -(-pulses // 128)
        passed = (self.loaded[slot] and seed >= self.mark[slot]
                  and seed + blocks <= TOP)
        if action == "check_zeroize":
            # A zeroize of the slot under check refuses the job
            self.clear(action_slot)
            passed = passed and action_slot != slot
        elif action == "check_commit":
            # The staging words are empty, so the slot takes a zero key
            self.key[action_slot] = 0
            self.loaded[action_slot] = True
            self.mark[action_slot] = 0
            passed = passed and action_slot != slot
        elif action == "check_end" and passed:
            # A job end during the check still reserves the range
            self.mark[slot] = seed + blocks
            passed = False
        if passed:
            self.mark[slot] = seed + blocks
        expected = keystream(self.key[slot], seed, blocks) if passed else []
        if not passed:
            consume = 0
            if action not in ("check_zeroize", "check_commit", "check_end"):
                action = "end"
        elif consume is None:
            consume = blocks
        padded = list(lengths) + [0] * (4 - len(lengths))
        self.emit(f"job {slot} {len(lengths) - 1} "
                  + " ".join(str(v) for v in padded)
                  + f" {seed:032x} {int(passed)} {blocks} {consume} {action} {action_slot}")
        for block in expected[:consume]:
            self.emit(f"blk {block:032x}")
        if passed:
            if action == "zeroize":
                if action_slot == slot:
                    self.clear(slot)
                    tail = []
                else:
                    self.clear(action_slot)
                    tail = expected[consume:]
            elif action == "zeroize_all":
                for other in range(SLOTS):
                    self.clear(other)
                tail = []
            elif action == "reset":
                self.reset_state()
                tail = []
            else:
                tail = []
            for block in tail:
                self.emit(f"blk {block:032x}")
        self.status()
        return passed


def directed(model, rng):
    key_a = rng.getrandbits(128)
    key_b = rng.getrandbits(128)
    key_c = rng.getrandbits(128)

    # Empty slot is refused
    model.job(3, [128], 0)

    # Plain jobs, one to four segments, rounding of NB
    model.commit(1, key_a)
    model.job(1, [64], 5)
    model.job(1, [64, 64, 65], 6)
    model.job(1, [4096, 4096, 4096, 4096], 1000)

    # Reuse: overlapping range refused, range at the mark accepted
    model.commit(2, key_b)
    model.job(2, [512], 100)
    model.job(2, [128], 102)
    model.job(2, [128], 99)
    model.job(2, [256], 104)

    # Seed at the wrap: NB = 2 refused, NB = 1 accepted and exhausts the slot
    model.commit(4, key_c)
    model.job(4, [129], TOP - 1)
    model.job(4, [128], TOP - 1)
    model.job(4, [64], TOP - 1)
    model.job(4, [64], 0)

    # Seed at the 26-bit slice boundaries
    model.commit(5, rng.getrandbits(128))
    model.job(5, [2048], (1 << 26) - 3)
    model.job(5, [1024], (1 << 52) - 2)
    model.job(5, [1024], (1 << 104) - 1)
    model.job(5, [640], (1 << 78) - 1)

    # Abort mid-job, then the same slot from its mark, bit-exact
    model.job(1, [4096, 4096], 5000, consume=3, action="abort")
    model.job(1, [1024], 5000 + 64)
    model.job(1, [1024], 5000 + 57, consume=0, action="abort")
    model.job(1, [1024], 5000 + 65)

    # Zeroize of another slot leaves the job alone
    model.job(1, [2048], 6000, consume=2, action="zeroize", action_slot=2)

    # Zeroize of the running slot ends the job
    model.job(1, [2048], 7000, consume=1, action="zeroize", action_slot=1)
    model.job(1, [128], 8000)
    model.commit(1, key_a)
    model.job(5, [512], 1 << 120, consume=0, action="zeroize", action_slot=5)
    model.commit(5, key_c)
    model.job(5, [512], 0, consume=2, action="zeroize_all")
    model.commit(0, key_a)
    model.commit(7, key_b)
    model.zeroize(7)
    model.job(7, [128], 0)

    # Zeroize or job end while the key check runs
    model.commit(6, key_b)
    model.job(6, [256], 10, action="check_zeroize", action_slot=6)
    model.commit(6, key_b)
    model.job(6, [256], 10, action="check_zeroize", action_slot=3)
    model.job(6, [256], 12, action="check_commit", action_slot=6)
    model.job(6, [256], 0)
    model.job(6, [256], 20, action="check_end")
    model.job(6, [256], 21)
    model.job(6, [256], 22)

    # Reset mid-job, then a commit in the first cycle after it
    model.job(0, [1024], 40, consume=1, action="reset")
    model.commit(0, key_b)
    model.job(0, [128], 40)


def random_jobs(model, rng, count):
    for slot in range(SLOTS):
        model.commit(slot, rng.getrandbits(128))
    for _ in range(count):
        slot = rng.randrange(SLOTS)
        segments = rng.randint(1, 4)
        lengths = [rng.randint(64, 1024) for _ in range(segments)]
        mark = model.mark[slot]
        choice = rng.random()
        if choice < 0.2:
            seed = max(0, mark - rng.randint(1, 3))
        elif choice < 0.3:
            seed = TOP - rng.randint(1, 40)
        elif choice < 0.4:
            seed = rng.getrandbits(128)
        else:
            seed = mark + rng.randint(0, 3)
        blocks = -(-sum(lengths) // 128)
        action = rng.choice(["end", "end", "end", "abort", "zeroize"])
        consume = rng.randint(0, blocks) if action != "end" else None
        action_slot = rng.randrange(SLOTS)
        model.job(slot, lengths, seed, consume, action, action_slot)
        if not model.loaded[slot]:
            model.commit(slot, rng.getrandbits(128))
        if action == "zeroize" and not model.loaded[action_slot]:
            model.commit(action_slot, rng.getrandbits(128))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_file")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-jobs", type=int, default=40)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = []
    model = Model(lines)
    directed(model, rng)
    random_jobs(model, rng, args.random_jobs)
    lines.append("done")
    os.makedirs(os.path.dirname(os.path.abspath(args.out_file)), exist_ok=True)
    with open(args.out_file, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    jobs = sum(1 for line in lines if line.startswith("job"))
    blocks = sum(1 for line in lines if line.startswith("blk"))
    print(f"stsgen_vectors: wrote {jobs} jobs and {blocks} blocks to {args.out_file}")


if __name__ == "__main__":
    main()
