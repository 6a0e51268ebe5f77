ROOT := $(abspath ../../..)
NAME := fint
TASKS ?= prove ends slope cover

include ../lemma.mk
