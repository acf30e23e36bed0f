# Sourced by the build scripts: where ccache is installed, the C++ compile of a Verilator build goes
# through it. It gives back an object file only for the same preprocessed text, compiler and flags,
# so a build gets the same objects as without it: the Verilator runtime library, which every build
# compiles, once per flag set, and for a mutant every file its one-line change leaves the same.
# OBJCACHE= (empty) turns it off; CCACHE_DIR is build/ccache unless set (scripts/mutants.py shares one).
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
  export CCACHE_NOHASHDIR=1 CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-4G}
fi
