"""Content stamps of the Verilator testbench builds, kept next to each binary."""

import hashlib
import json
import os
import time
from pathlib import Path

STAMP = "stamp.json"

# Variables that the generated makefile takes from the environment
MAKE_ENVIRONMENT = ("CXX", "LINK", "CXXFLAGS", "CPPFLAGS", "LDFLAGS", "VERILATOR_ROOT")

# A file written this close before the build started may still carry an older time,
# because the kernel stamps files from a coarse clock
CLOCK_SLACK_NS = 50_000_000


def file_digest(path):
    digest = hashlib.sha256()
    with open(path, "rb") as stream:
        for block in iter(lambda: stream.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def environment():
    return {name: os.environ[name] for name in MAKE_ENVIRONMENT if name in os.environ}


def inputs_read(folders, generated):
    """Every file Verilator read for the builds in these folders, from the dependency
    files it writes there, leaving out what an earlier step of the same build wrote."""
    files = []
    for folder in folders:
        for dependencies in sorted(Path(folder).glob("*__ver.d")):
            words = dependencies.read_text().replace("\\\n", " ").split()
            if ":" not in words:
                continue
            for word in words[words.index(":") + 1:]:
                if word not in files and not Path(word).resolve().is_relative_to(generated):
                    files.append(word)
    return files


class Stamp:
    """What a binary was built from: the Verilator command of every step, the make
    environment, and the digest of every input file. Relative paths are taken from the
    folder Verilator ran in."""

    def __init__(self, root, folder, binary, commands):
        self.root = Path(root)
        self.path = Path(folder) / STAMP
        self.binary = Path(binary)
        self.commands = [list(command) for command in commands]
        self.started = 0
        self.unseen = True

    def stale(self):
        """The reason to build again, or an empty text when the binary can be reused."""
        self.unseen = True
        if not self.binary.is_file():
            return "no binary"
        try:
            stamp = json.loads(self.path.read_text())
        except (OSError, ValueError):
            return "no stamp"
        if not isinstance(stamp, dict) or not isinstance(stamp.get("inputs"), dict):
            return "bad stamp"
        if stamp.get("environment") != environment():
            return "make environment changed"
        if stamp.get("binary") != file_digest(self.binary):
            return "binary differs from its stamp"
        self.unseen = False
        if stamp.get("commands") != self.commands:
            return "flags changed"
        for name, digest in stamp["inputs"].items():
            path = self.root / name
            if not path.is_file():
                return f"{name} missing"
            if file_digest(path) != digest:
                return f"{name} changed"
        return ""

    def clear(self):
        """Drops the stamp and notes the start of a build."""
        self.path.unlink(missing_ok=True)
        # Verilator skips a run whose command and source digests match its own record, and
        # make then keeps the old objects. Drop that record when the cause is one Verilator
        # cannot see, such as the make environment.
        if self.unseen:
            for record in self.path.parent.rglob("*__verFiles.dat"):
                record.unlink()
        self.started = time.time_ns() - CLOCK_SLACK_NS

    def write(self, folders, generated):
        """Stamps a finished build. Returns an empty text, or why it was left unstamped."""
        names = inputs_read(folders, Path(generated).resolve())
        if not names:
            return "no dependency file from Verilator"
        inputs = {}
        for name in names:
            path = self.root / name
            if not path.is_file():
                return f"{name} missing after the build"
            # The digest must be that of the text Verilator read
            if path.stat().st_mtime_ns >= self.started:
                return f"{name} changed during the build"
            inputs[name] = file_digest(path)
        stamp = {"commands": self.commands, "environment": environment(),
                 "binary": file_digest(self.binary), "inputs": inputs}
        self.path.write_text(json.dumps(stamp, indent=1) + "\n")
        return ""


def built_text(text, cause, unstamped):
    """The build line of a runner, with why it built and any reason it left no stamp."""
    text += f", because {cause}"
    return text + (f", left unstamped because {unstamped}" if unstamped else "")
